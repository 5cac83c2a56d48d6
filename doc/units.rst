Batna-OLT units
===============

The block is eleven units in one clock domain, and fourteen with the 1.25 Gb/s
upstream path (``US1G_EN = 1``), whose units are ``bat_us1g_pcs``,
``bat_us1g_fec`` and ``bat_us1g_mac``. The shared types are in
``bat_pkg``. Every type that crosses a link of the 1.25 Gb/s path, with the
line code constants and the 8b/10b tables, is in ``bat_us1g_pkg``, which
imports ``bat_pkg``. The three 1G units, ``bat_us_sync``, ``bat_us_mac``,
``bat_stats_port`` and ``bat_olt`` import it, so it is in the file list of
every build, also with ``US1G_EN = 0``. The decoder core's own types (the
syndromes and the correction record) are in ``bat_us1g_fec_pkg``, which only
``bat_us1g_fec`` and its core import. ``bat_olt`` connects the units by name.
This note gives each
unit's contract with its neighbours: what crosses each link, when, and what
happens when requests meet. The ports themselves are those of the instances in
``bat_olt``.

Common rules
------------

- Every link between units is valid/ready unless it is listed as a pulse. A
  pulse link has no ready and its receiver takes every pulse. A valid, once
  raised, stays until its transfer, with one exception: the allocator
  withdraws a request whose LLID's REGISTERED bit falls before it is taken.
- Every unit drives a full ``evt_vec_t`` with its own events as one-cycle
  pulses and zero elsewhere. The top ORs them and ``bat_stats_port`` counts
  them. Each event index belongs to one unit, except ``EV_US_CODE_DROP``,
  which no unit pulses. The 10G path can end up to three frames on coding
  errors in one cycle, so ``bat_us_mac`` gives their number as an amount
  (``o_code_count``) that ``bat_stats_port`` adds to ``US_CODE_DROP``.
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
  one-cycle ``ack`` carrying ``rdata``. A unit answers within 4 cycles of the
  request. A request that ``i_presetn`` abandons is still held until its
  answer, which ``bat_regs`` drops, and only a new request to the same unit
  waits for it. So ``bat_regs`` meets the 8-cycle PREADY bound, also in the
  first access after ``i_presetn``.

bat_time
--------

``o_now`` is a register. It is zero, with fraction zero, in the cycle that ends
with the first clock edge at which ``i_rst_n`` is sampled high, and each edge
after that adds 4 fifths. ``o_sweep_addr`` is zero in that same cycle. The fraction
therefore runs 0, 4, 3, 2, 1 and ``tq`` advances by 0, 1, 1, 1, 1. The
package functions ``time_add``, ``time_round``, ``ltime_round`` and ``tq_diff``
are the only time arithmetic in the design. Every comparison of two times is a
signed 32-bit difference. The exception is an elapsed time compared with a
limit, which the discovery unit does unsigned: the time since the sweep
against the reset hold, whose limit is below 2^28, and the time since the
last discovery request against ``DISC_PERIOD``. That register takes every
32-bit value, and a signed difference would cover only half of them.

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
its LLID is not in ``i_llid_active`` of the cycle before the take.
``o_gate_done_valid`` pulses once for every GATE taken, with ``cancelled``
set for one not sent.

Timestamp. The timestamp is ``time_round`` of ``i_now`` in the cycle the /S/
block leaves, written into the frame before the FCS is computed over it.

Timing. A descriptor takes part in the choice from the second cycle after it
is presented. An MPCP frame's /S/ block leaves exactly 4 cycles after its
``o_reg_ready`` or ``o_gate_ready``, and ``o_gate_done_valid`` follows one
cycle after the ready. While an MPCP frame is eligible, client frames wait for
its start. Configuration fields in an MPCP frame are sampled in the cycle its
descriptor is loaded as the candidate (interface, MPCP frames). The late
check subtracts ``GATE_LEAD`` from the first grant's start in every cycle,
and the take decides on the result registered two cycles before it, so a
``GATE_LEAD`` write that completes in ``w`` counts for a take from ``w + 3``.
A GATE carries only ``count`` grants, and a discovery GATE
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

Upstream rates. ``gate_desc_t`` and ``reg_desc_t`` carry ``rate_1g``, and
``reg_desc_t`` also ``fec``. A discovery GATE with ``rate_1g`` set gets flag
bit 4 and ``SYNC_TIME_1G`` in its sync time field. A REGISTER with
``rate_1g`` set gets ``SYNC_TIME_1G``, ``LASER_ON_1G`` and ``LASER_OFF_1G``
in place of the 10G values, and its upstream FEC byte is ``fec`` when its
flags are register and zero otherwise. The values are sampled as the
candidate loads, like every configuration field of an MPCP frame.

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
blocks back far enough that every block leaves with its final kind. Up to the
end of the burst's last codeword the kind follows the codeword position:
``BK_LAST_DATA`` at position 26, ``BK_PARITY`` at 27 to 30 and ``BK_DATA``
elsewhere. ``cw_start`` marks the first block of each codeword,
``burst_start`` the first block after the delimiter, and ``burst_end`` the
last block passed on. ``o_tag`` is valid with the ``burst_start`` slot and
holds the window's LLID, the discovery flag, the delimiter's arrival time to
the line bit and the seed.

The arrival time is the ``localTime`` of the cycle in which the delimiter's
first bit was on ``i_pma_data``, plus its bit offset in that word. The first
block after the delimiter leaves on ``o_slot`` 11 cycles after that cycle.

Burst end
~~~~~~~~~

The block N that ends a burst's last codeword, and the limit, are those of
the interface specification (Upstream burst reception). At such an N the four
blocks before it leave as ``BK_PARITY`` with ``burst_end`` on the fourth, and
the block before them as ``BK_LAST_DATA``, whatever their positions. N and
every later block of the burst are dropped. A burst cut at its limit with no
such N ends on its latest block within the limit that is not at positions 27
to 29. That block keeps its positional kind and carries ``burst_end``. At
position 30 it completes a codeword, which leaves whole, and anywhere else
the decoder treats the unfinished codeword as uncorrectable.

An end delimiter with its last bit ``d`` line bits past the limit gives:

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - ``d``
     - end
     - blocks passed on
   * - 0 or less
     - normal
     - every block up to the fourth parity block, ending as above
   * - 1 to 131
     - ``BURST_CUT``
     - the same
   * - 132 to 197
     - ``BURST_CUT``
     - the fourth parity block started past the limit, so the burst ends on
       the third parity block when ``k`` is 24 or less, on the second when
       ``k`` is 25, on the first when ``k`` is 26 and on the 27th data block
       when ``k`` is 27, each with its positional kind
   * - 198 or more
     - ``BURST_CUT``
     - the blocks within the limit, ending as a cut burst with no N

When the end delimiter is lost, a last codeword of 1 to 26 data blocks ends at
its parity headers wherever the limit falls, provided its fourth parity block
is within it. The burst then passes nothing on but stays open, and holds the
receiver reset off, until the limit. A discovery burst ends at N instead and
counts a cut there, with its hold timed from N as after an end delimiter, so
a later burst in the window is not counted as a collision. A last codeword of
27 data blocks is complete by position. The blocks after it leave as
codewords with positional kinds until a parity-header end, the limit or a new
delimiter, whatever the line carries.

N is examined when it enters the first look-ahead stage, where the five
blocks before it are still held. The window check reports the limit only for
a word it has passed, which can be two cycles after N is examined. An end
found at N is therefore taken at once, and a close of the same window in the
next two cycles that falls before the last bit of N turns it into a cut. The
cut is counted, unless a discovery burst's header end counted it already, and
the receiver reset hold is stretched to the cut's end cycle. When even the
fourth parity block started past the limit, the burst's blocks, still in the
look-ahead stages, are also cut back as if N had not been found. Only a close
in the very next cycle can do that.

Special cases
~~~~~~~~~~~~~

- A delimiter accepted while an older burst is open starts the new burst.
  It counts ``EV_COLLISION`` when both are in one discovery window, and
  ``EV_BURST_CUT`` for the older burst otherwise. A delimiter inside the end
  delimiter that ends the older burst as its N, in a kept pair, is not such
  a case (the bullet on two bursts cut by one close). Let ``W`` be the start of the 132-bit word that carried the new
  delimiter's first bit. The old burst keeps each pair of its blocks (blocks
  ``2i`` and ``2i + 1``) whose first block starts before ``W`` plus 66 bits,
  and drops the rest. Every old block that ends before the delimiter is
  therefore kept, and a kept block can overlap the delimiter or the new
  burst's first block. Each kept block has already been examined as N. When
  none of them ended the last codeword, the old burst ends on its latest kept
  block that is not at positions 27 to 29, and otherwise it loses nothing
  more.
- A second delimiter in a unicast window, or one in a cancelled window, is
  unexpected. An inactive LLID is checked first and gives ``EV_BURST_DEREG``.
  Delimiters during the sweep are ignored.
- ``EV_COLLISION`` is counted here. Signal detect that falls inside an open
  discovery window with no delimiter
  seen while it was high counts a collision.
- Two bursts of one discovery window can be cut by one close. A delimiter
  that starts within the limit, inside the end delimiter that is the N of
  the burst before it, in a pair that the older burst keeps, is accepted and opens a burst that the limit cuts, and the same close
  finds that the end delimiter ended past the limit, which makes that burst
  a cut too. No collision is counted. When the new burst's first block pair
  has passed the head by the close, the two cuts fall in one cycle, and the
  aligner counts the second one in the next cycle, in which no other cut can
  come. Otherwise the new burst's cut comes a cycle later by itself. Discovery
  bursts have no link event, so only ``EV_BURST_CUT`` can be a cycle late.
- The receiver reset is timed from the ports as the interface specification
  states (Upstream burst reception). A burst end found early in its cycle is
  held a cycle or two longer, so that the hold always ends the same number of
  cycles after the end at the pins.
- A discovery window is popped when ``i_word_time`` reaches its start less
  ``WIN_TOL + 4``, and a unicast window when it reaches the earlier of its
  expected delimiter and its end, less ``WIN_TOL + 4``. ``bat_grant`` must
  mark a cancelled window before then. ``EV_BURST_MISSED`` follows
  ``localTime`` by about 5 cycles.

The window check pops ``i_win`` in time order as described in the interface
specification, Upstream burst reception. The missed-window link event
carries the LLID of each missed unicast window, and no other unit takes a
missed-window report.

Tolerance and lead
~~~~~~~~~~~~~~~~~~

The window check holds up to two windows that it has popped. It takes
``WIN_TOL`` and ``LEAD`` for a window in the cycle it pops it, and keeps
the window's zone, limit and pulse time from those values. Before the pop,
the head's pop time follows ``WIN_TOL`` of the current cycle and its pulse
time the ``LEAD`` of the cycle before. A pulse raised for the head in cycle
``t`` therefore rises in ``t + 1`` by the ``LEAD`` of ``t - 1``, and a lower
``LEAD`` from a write that completes in cycle ``w`` applies to a pulse of
the head that rises in ``w + 3`` or later.

``o_win_open`` is a register, high while the window check holds a popped
window. It rises in the cycle after the pop and stays high up to and
including the cycle in which the window check closes the window, the 4th
cycle after the first cycle whose ``localTime`` is past the window end plus
the window's ``WIN_TOL``, because ``i_word_time`` follows ``localTime`` by 4
cycles. bat_grant uses it for the schedule's busy state.

A window appended to an empty list reaches ``i_win`` 3 cycles after the
append, the window check shows it as head in the next cycle, and its pulse
can rise in the cycle after that, 5 cycles after the append. bat_grant's
placement rule keeps every pulse due no earlier than that (bat_grant,
Earliest arrival).

A window behind another takes the same 5 cycles from that one's pop. The
pop comes 2 cycles after the first cycle whose ``i_word_time`` reaches the
pop time, so ``localTime`` in the 4th cycle after the pop is less than
``X - WIN_TOL + 5`` TQ, where ``X`` is the start of a discovery window or
the earlier of the expected delimiter and the end of a unicast window. The
gap puts the next window's pulse due no earlier than the end plus
``WIN_TOL + 7``, so the head is always shown before its pulse comes due.
The end is taken for a unicast window shorter than ``LASER_ON +
SYNC_TIME``, whose delimiter is expected after its end. HGRANT and
``ACK_LEN`` have no minimum length, and a pop timed from the delimiter
alone would show the next window too late. Such a window is closed, and
counted missed, at its end plus ``WIN_TOL`` like any other.

Both rates
~~~~~~~~~~

The window tracker serves windows of both rates from the one list. Each list
entry carries the window's ``rate_1g``, and for a 1G window ``bd`` holds the
expected first start (window start + ``LASER_ON_1G`` + ``SYNC_TIME_1G``). The
tracker pops, queues, closes and pulses 1G windows exactly as 10G ones, with
the first start in place of the delimiter. Only the slot shown to the 1G
receiver, and with it the missed count, outlasts the close (below).

``o_pma_rx_rate`` is a register that takes the window's rate in the cycle in
which that window's pulse rises. The leave-out rule is skipped for a window
whose rate differs from the register. While the register is 1, and in the 8
cycles of a pulse in which it falls to 0, the delimiter search takes no hit
and the signal detect rule for discovery windows is off. At a switch to 1
the search pipeline's hits from words before the pulse are reported within
3 cycles, and the 1G receiver examines nothing until the pulse has ended.
At a switch to 0 the 1G receiver reports on the words before the pulse up
to the pulse's 7th cycle, when a first start whose preamble byte 4 ended in
the cycle before the pulse is decided, and the search reports only on words
after the pulse. The two therefore never report in one cycle, and every
report counts one event.

The unit arms ``bat_us1g_pcs`` with ``o_arm1g``, two slots in the order of
the local queue. A slot carries the window's slot id, LLID, discovery,
cancelled and closed flags, its acceptance span (``acc_lo``, ``acc_hi``),
its limit (``close``), and ``active``, which is ``i_llid_active`` of its
LLID in the current cycle. The slot id is 2 bits and counts the 1G windows
popped, modulo 4.

A slot is valid from the cycle after its window is popped up to and
including the 9th cycle after the first cycle whose ``localTime`` is past
its limit. That is 5 cycles after the close, and ``closed`` is set in them.
The 1G receiver decides a first start up to 10 cycles after the cycle that
held its first UI, so a start within the limit, whose first UI came no
later than the cycle before that first cycle, is always decided while its
slot is valid. The closed slot costs no third entry. The gap after each
window is at least ``LEAD + WIN_TOL + 7`` TQ, so the window after next is
popped at least 28 TQ after this window's limit, and the slot has left
within 9 TQ of it.

A unicast slot that leaves ``o_arm1g`` with no ``accept`` or ``dereg``
reported for it counts ``EV_BURST_MISSED`` in the next cycle, the 10th after
the first cycle whose ``localTime`` is past its limit, unless it was
cancelled. A burst counted in ``EV_BURST_DEREG`` is thus not also counted
missed, as at 10G. The tracker records the ``accept`` and ``dereg`` reports
of each slot for this count only. ``bat_us1g_pcs`` keeps its own record of
accepts for its decisions (bat_us1g_pcs, Windows), so the slot does not
carry it.

A 10G delimiter never matches a 1G window, and the signal detect rule of
the 10G search applies only to 10G discovery windows. A ``dereg`` report
carries no arrival time, so the tracker leaves the window's pulse out from
the cycle of the report, which can be one cycle earlier than at 10G when
the report comes in the 9th cycle after the first UI. An ``unexpected``
report carries no slot id, so an unexpected start in a cancelled 1G window
does not leave its pulse out. 1G MPCP messages wait in their FIFO during
the sweep after ``i_rst_n``.

``o_rate1g``, ``o_rx_reset`` and ``o_sd`` (the output of the signal detect
synchronizer) go to the same unit. The 1G receiver decides each burst from
these and reports back on ``i_evt1g`` (below), and the tracker counts what
it reports:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - report
     - counted as
   * - ``accept``, with slot id and arrival
     - ``EV_BURST_OK`` and link lane 0, recorded for the missed count
   * - ``unexpected``
     - ``EV_BURST_UNEXPECTED``
   * - ``dereg``, with slot id
     - ``EV_BURST_DEREG`` and link lane 0, recorded for the missed count
   * - ``cut``, with slot id
     - ``EV_BURST_CUT`` and link lane 2
   * - ``collision``
     - ``EV_COLLISION``, from inside a frame or from signal detect
   * - ``burst_end``, with end cycle
     - ends the receiver reset hold of an accepted burst 7 cycles after the
       end cycle

An ``accept`` comes at most 10 cycles after the cycle that held the first UI
of the first start, and the hold starts in the 11th, timed from the arrival
time that the report carries. The hold ends as in the interface
specification (1.25 Gb/s upstream, Reception), and is empty when it would
start after its end. An ``accept`` can thus come for a slot whose limit hold
the tracker has already ended, and it then starts no hold. Reports for a
slot that has closed in the meantime still count against its LLID.

``burst_end`` is reported only for a burst that was accepted (also one cut
later), and only for the ends that the receiver sees: lost lock, signal
detect low, and the next pulse or a fall of ``i_rate1g``. It arrives in the
7th cycle after the end cycle, which is the last cycle of the hold, so the
tracker must end the hold on the report in the cycle it arrives, with no
register stage in between. It always comes after the burst's ``accept``,
because a start counts only when its burst is still open after the fourth
code-group after it. An end at the limit is never reported. The
tracker ends that hold itself, after the 7th cycle after the first cycle
whose ``localTime`` is past the limit.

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

Each lane holds one verdict and one correction store. A codeword's verdict
comes 53 cycles after its first pair and holds until the lane's next verdict,
70 or more cycles after it, while its data blocks are read out of the delay
RAM from 53 to 67 cycles after its first pair. The next codeword's search
rewrites the store 16 symbols a cycle from 38 cycles after its own first pair,
so every group is rewritten exactly one cycle after the last block that reads
it was read. A block therefore takes only the verdict and corrections of its
own codeword, also when its lane is taken again after exactly 17 cycles.

An unfinished codeword keeps its lane for the whole 17 cycles. Its first block
is stored before the cut is known, and it takes its failed verdict from the
lane as that block leaves. Freeing the lane at the burst end would let the
next codeword's verdict replace that one before the cut codeword's blocks
have left, so every lane would need a second verdict entry and a second
correction store. We keep one of each, and a codeword offered that lane
within the 17 cycles is marked and counted as above.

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

Bursts in separate windows always keep to this spacing, because
``bat_grant`` leaves the gap ``G`` after every window and chooses it so that

    ``LASER_ON + SYNC_TIME + G >= WIN_TOL + 4`` TQ.

Each burst's first block reaches the decoder a fixed time after its
delimiter, and each burst may land up to ``WIN_TOL`` from its expected time.
The tightest case under this rule is three bursts in back-to-back windows:

- The first carries 82 data blocks, four codewords of which the last has
  ``k = 1``. With parity and delimiters that is 100 blocks, exactly 40 TQ,
  so it fills its grant and its last codeword starts 6 blocks (2.4 TQ)
  before the window end. It lands ``WIN_TOL`` late.
- The second carries one shortened codeword in a grant of 3 TQ past its
  overhead.
- The third lands ``WIN_TOL`` early, and its first codeword starts one block
  after its delimiter.

The last codeword of the first burst and the first codeword of the third,
two places apart, then start
``2 (LASER_ON + SYNC_TIME + G) + 5.8 - 2 WIN_TOL`` TQ apart, which is at
least 13.8 TQ (2,277 line bits, 34.5 blocks). Three bursts of one shortened
codeword each are 0.2 TQ farther apart, because such a burst takes 7 blocks
of its 3 TQ grant. The other terms of ``G`` only widen the spacing: with
``SYNC_TIME`` at its floor of 5 and ``G`` at least ``2 WIN_TOL`` the same
case is at least ``15.8 + 2 WIN_TOL`` TQ apart. The reset values of the
registers give 118 TQ of overhead between bursts.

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

After ``i_rst_n`` the output stays empty for 54 cycles, until every entry read
has been written since the reset, so no block from before the reset leaves.
An empty output slot has ``bad``, ``burst_start`` and ``burst_end`` low, and
no output depends on the RAM's contents from before the reset or at power-up.

bat_us_mac
----------

The descrambler is loaded with the tag's seed at each ``burst_start``. The unit
decodes 64B/66B, delineates frames, checks the preamble CRC-8, the LLID (the
window's LLID, or the broadcast LLID in a discovery window) and the FCS, and
drops and counts each failing frame once, under the first failing check in that
order. A frame with an invalid block or cut by the burst end is counted in
``US_CODE_DROP``. A frame with any block marked bad is dropped if it fails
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

Coding drops leave one cycle after their frames end in the receive stage, as
one event on link lane 0 and as their number on ``o_code_count`` (2 bits) in
the same cycle, and nothing queues. The receive stage takes two blocks a
cycle, and each block ends at most one frame on a coding check: a start
inside a frame, an invalid block, or a terminate block that ends a frame
under 64 or over 2,000 bytes or without its whole preamble. A burst end in
the second block also cuts the frame that this block opened, so a cycle
holds 0 to 3 coding drops. A burst end in the first block leaves the second
one empty.

Client frames pass through a 256-beat output FIFO in RAM. A frame is written as
it arrives and committed at its end. If the FIFO cannot hold it, or it fails a
check, it is rolled back and counted.

Second source
~~~~~~~~~~~~~

With ``US1G_EN = 1`` the unit also takes the 1G path's output and events, so
that the AXI-S output, ``o_msg``, ``o_rpt``, the port events and the link
lanes stay one each.

- Output. The output stage takes whole frames in turn from the 10G output
  FIFO and from ``bat_us1g_mac``'s FIFO (``i_us1g_beat`` with valid and
  ready). At each frame boundary it starts a frame from the FIFO that it did
  not serve last, when that FIFO holds a committed frame, and otherwise from
  the other. A frame, once started, is sent to its last beat. The delivered
  lane and ``EV_US_FRAME`` follow the output, so they are shared.
- MPCP messages. A 1G message (``i_msg1g``, a pulse) waits in a 4-entry
  FIFO and is offered for one cycle in a cycle in which the 10G path offers
  none, with the same ready rule and drop as a 10G message.
  ``mpcp_msg_t`` gains ``rate_1g``, set for a message from the 1G path, so
  that the control plane can tell a 1G REGISTER_REQ.
- Port events. Every 1G outcome (``i_out1g`` from ``bat_us1g_mac``, and the
  MPCP counts of the messages above) and every 1G coding drop (``i_code1g``
  from ``bat_us1g_fec``) pulses its port event at once on ``o_evt1g``, a
  second event vector that holds only the eight upstream frame counters
  (``US_CRC8_DROP`` to ``US_MPCP_DROP``). ``bat_stats_port`` adds it to the
  10G amounts of the same counters, so no 1G port event waits.
- Link events. 1G events of unicast windows leave on link lane 3 and nowhere
  else, at most one in 8 cycles. An outcome waits in a 4-entry FIFO, and
  the coding drops wait in one coding entry (link and count) that adds
  every further drop until it leaves. When the lane is free, the FIFO head
  goes first and the coding entry next, so an outcome waits at most 8
  cycles and a coding drop at most 16.

These bounds come from the 1G line. Outcomes come at least 35 cycles apart
(a frame of at least 71 bytes read at 2 bytes a cycle), so the FIFO holds
one entry. A frame and the start of the next one take at least 8
code-groups, so 1G coding drops come at least 4 cycles apart and a coding
entry adds at most 5 in its 16 cycles, within the lane's 1 to 7. All coding
drops of a burst have the window's link, and the last one of a burst comes
at least 22 cycles before the first one of the next burst (the least gap
``G1`` less ``2 WIN_TOL``, 14 TQ, and 4 TQ of sync time), so the coding
entry has left before a drop of another link arrives. An assertion checks
this.

Both output FIFOs have 256 beats. With ``i_us_tready`` high a committed
frame waits at most for one frame of the other path, at most 125 beats and
cycles. In that time the 10G path writes at most 111 beats (27 data blocks in
every 31 line blocks, 13.94 bytes a cycle, and one codeword at the full 16
bytes a cycle), so the 10G FIFO holds at most 125 + 111 = 236 beats. The 1G
path writes at most 2 bytes a cycle, 16 beats in 125 cycles, so its FIFO
holds at most 141. Neither drops a frame while the client keeps up.

Lanes 0 and 1 carry the 10G path alone, as in release 1.0, and lane 3 the
1G path at most once in 8 cycles, so the statistics queue bounds hold
(bat_stats, Queues).

bat_us1g_pcs
------------

The unit aligns, decodes and delineates the 1G line and decides each burst
against the windows that ``bat_us_sync`` arms. It is the only 1G unit that
reads a window. Everything after it works from the context that travels with
each frame.

Alignment. The comma search compares the 7-bit comma of K28.5 at the 16
offsets that end in each new word (a 26-bit window of the last two words).
Lock, strikes and the running disparity follow the interface specification
(1.25 Gb/s upstream, Comma lock). The search runs only in cycles in which
``i_rate1g`` and ``i_sd`` are high and ``i_rx_reset`` is low, and every
pulse, every burst end and ``i_rst_n`` drop the lock.

Gearbox. A 32-bit shift register holds the UI not yet taken. Each cycle
brings 16 UI and the unit takes every complete code-group at the locked
alignment, one or two a cycle. Five cycles bring exactly 80 UI and eight
code-groups, so for a given alignment the pattern of ones and twos repeats
with ``bat_time``'s phase, and every code-group is decoded exactly 3 cycles
after the cycle whose word held its last UI. A code-group's first UI is the
word's ``localTime`` plus its bit offset, 4 UI to a fifth.

When the third K28.5 of a lock ends at bit 0 to 5 of its word, the rest of
that word holds the whole code-group after it, the second code-group of an
/I/. That code-group is skipped: it is not decoded, not passed on and not
checked for strikes, so the register never holds more than 9 UI and no
cycle yields three code-groups. It still updates the running disparity, as
every received code-group does, so the disparity it leaves goes to the
delineation stage with the code-group before it. In the sync time every /I/
is K28.5 D16.2 with the K28.5 in the negative column, so without that update
the next K28.5 would be read in the wrong column and cost a strike.

Decode and frames. Each code-group is looked up in both columns of the
table, and the decoder passes both entries on with the disparity that each
column leaves. Outside a frame, the raw 50 UI at each even position are
compared with both start patterns, and inside an FEC frame's data the raw
20 UI at each code-group with both columns of /T/ /R/. Each start needs the
four code-groups after it, so frame delineation runs 3 cycles behind the
decoder. The running disparity is kept at the delineation stage, which
classes each code-group as data, one of the six special code-groups, or
invalid, and counts the strikes. A start is known there before its start
code-group is classed. The five code-groups of the start are then not
classed. They count as valid for the strikes, preamble bytes 1 to 4 leave
with their known values, and the disparity after preamble byte 4 is set to
the value of the interface specification (negative after /S/, positive
after /SF/). Starts, ends, orphan runs, the length limit and the
errors of a frame are those of the interface specification (FEC frames,
Reception). The unit counts the parity of an FEC frame from its data length
with a block counter that wraps at 239, so ``n`` needs no divider. A K28.5
is found in either column, so one with a disparity error still ends a frame
or a run, while a /T/ must be valid in the current column to end a plain
frame.

An orphan run leaves as a frame of one zero byte with ``first``, ``last`` and
``bad`` set, so that it is counted on the path of every other coding drop.
The byte leaves with the run's last code-group, or with the burst end when
that ends the run. A run that ends at a start is thus reported before the
start is decided, and at least two code-groups ahead of the next frame's
preamble byte 1. Its context has ``disc`` set and LLID zero until the burst
is accepted, so a run before the burst's first start counts on the port
only, also when that start turns out unexpected. The limit does not apply to
orphan runs. Nothing leaves for a burst once it is discarded.

A start counts only when its burst is still open after the fourth
code-group after it, so a burst end never falls on preamble bytes 1 to 4 of
a frame that was opened. Only the limit can leave a frame with no byte of
its own, when its start is within the limit and its preamble byte 1 is not.
Such a frame leaves as one zero byte with ``first``, ``last`` and ``bad``
set, in the cycle in which its preamble byte 1 would have left. When it is
the burst's first frame, the ``accept`` leaves with that byte.

Collisions. In a discovery slot the unit counts signal detect (``i_sd``)
that falls before the slot's limit with no start found since it rose, or
since the slot's pulse ended when it was already high, and reports it as a
``collision``. A start counts here only when all of its 50 UI came before
the fall, so the unit decides 6 cycles after the fall, when every such start
has been found.

Windows. The first start of a burst is decided in the cycle in which its
report leaves with its preamble byte 1, the 8th cycle after the cycle whose
word held that byte's last UI, from ``i_arm1g`` of that same cycle. This is
also the cycle whose LLID state counts in the interface specification. The
start is checked against both valid slots, whose spans never overlap, and
matches a slot when its first UI lies in the slot's span and within the
slot's limit. A slot with ``closed`` set still matches, because it stays on
``i_arm1g`` until every start within its limit has been decided (bat_us_sync,
Both rates). Matching a unicast slot that is inactive gives ``dereg``, a
cancelled slot or a unicast slot that has accepted a burst gives
``unexpected``, and any other match gives ``accept``, so a discovery slot
accepts any number of bursts. No match gives ``unexpected``.

The unit keeps its own accepted flag for each of the four slot ids. An
``accept`` of a unicast slot sets the flag of its id, and a flag clears in
every cycle in which no valid slot carries its id. Any later first start is
decided in a later cycle and sees the flag, also one that follows a signal
detect dip a few code-groups after the first. The decision and the slot's
LLID, discovery flag and limit are latched for the burst, and the burst's
frames and events use them to its end, whatever the slots do meanwhile.
Each frame's own start time goes into its context, because the RTT of an
MPCPDU is taken at the start of its own frame.

.. list-table::
   :header-rows: 1
   :widths: 22 8 14 56

   * - port
     - dir
     - type
     - meaning
   * - ``i_pma_rx1g_data``
     - in
     - 16 bits
     - the 1G receiver word
   * - ``i_rate1g``, ``i_rx_reset``, ``i_sd``
     - in
     - 1 bit each
     - ``o_pma_rx_rate``, ``o_pma_rx_reset`` and the synchronized signal
       detect, from ``bat_us_sync``
   * - ``i_arm1g``
     - in
     - ``us1g_arm_t [2]``
     - the armed 1G windows
   * - ``o_evt1g``
     - out
     - ``us1g_pcs_evt_t``
     - pulses ``accept``, ``unexpected``, ``dereg``, ``cut``,
       ``collision`` and ``burst_end``, with slot id, arrival time and end
       cycle
   * - ``o_byte``
     - out
     - ``us1g_byte_t [2]``
     - frame bytes with ``valid``, ``data``, ``first`` (preamble byte 1),
       ``data_last`` (last FCS byte), ``parity``, ``last`` (the frame's
       last byte) and ``bad`` (PCS error, valid with ``last``)
   * - ``o_ctx``
     - out
     - ``us1g_ctx_t``
     - the frame's context, valid with ``first``
   * - ``o_code_err``
     - out
     - 2 bits
     - invalid code-groups counted in ``US1G_CODE_ERR`` this cycle

A frame's bytes leave exactly 8 cycles after the cycle whose word held each
byte's last UI. There is no ready, because the line cannot wait. An ``accept``
leaves with preamble byte 1, at most 10 cycles after the cycle that held the
first UI of the start. For a start whose first UI is at bit 13 to 15 of its
word, preamble byte 1 ends two words later, and at bit 15 the last UI of the
start pattern is in the fifth word.

A frame cut at the limit gets ``last`` with ``bad`` on its latest byte
within the limit. Which byte that is follows from arrival times alone, so
the byte carries ``last`` in the cycle in which it leaves anyway, and a
code-group past the limit never becomes a byte of the frame. A frame ended
early or with its burst gets ``last`` with ``bad`` in the 8th cycle after
its end cycle. The end cycle of an early end is the cycle whose word held
the last UI of the code-group that ends the frame, and that of a burst end
is given in the interface specification (1.25 Gb/s upstream, Reception).
When the frame's latest byte leaves in that cycle it carries ``last``, and
otherwise ``last`` goes on a byte of value zero in that cycle. The zero
byte, like the one of a frame with no byte of its own, is a carrier for
``last`` and is not a byte of the frame. It has ``parity`` and
``data_last`` clear, so it never completes a block.

The two byte slots are packed. Slot 0 holds the earlier byte, and slot 1 is
valid only with slot 0. A cycle never holds bytes of two frames (an orphan
run counts as a frame here), because frames are separated by at least /T/,
/R/ and a start, and an orphan run's byte leaves two code-groups ahead of the
next preamble byte 1. ``first`` is therefore always in slot 0.

``burst_end`` is sent for an accepted burst that ends by lost lock, by
``i_sd`` low, or by a pulse or a fall of ``i_rate1g``, in the 7th cycle
after its end cycle and with that cycle's ``localTime``. Ends at the limit
are left to ``bat_us_sync`` (bat_us_sync, Both rates).

The limit ends an accepted burst for everything after it. ``cut`` leaves
with the cut frame's last byte, with the zero byte of a frame that has no
byte of its own, or, for a start past the limit, in the cycle in which its
preamble byte 1 would have left. It is counted once per burst, and nothing
of the burst leaves after it, so an orphan run behind a cut frame is not
reported. Code-groups past the limit count no collision and nothing in
``US1G_CODE_ERR``, so a K28.5 just past the limit gives a cut and not a
collision.

The delineation sends lost lock to the gearbox in the cycle in which it
finds it, when the gearbox takes the 5th word after the word ``w`` that held
the code-group that lost it. The code-groups of ``w`` after that code-group
and those of the four words between have already gone out at the old
alignment. They belong to no burst, so they are not delineated and count no
strike and nothing in ``US1G_CODE_ERR``, and they cannot cost the next burst
its lock.

The comma search runs in every word in which it may run, locked or not, and
a second gearbox state, the shadow, follows each lock it finds as the
gearbox would have run it from there, running disparity included. The
shadow holds a lock for the four words after the word that found it. A word
in which the search does not run (``i_sd`` low, a pulse, ``i_rate1g`` low)
drops the shadow, as it would end a locked burst. In the word in which the
loss arrives, ``w + 5``:

- a lock found in that word itself is taken as any other lock, also when the
  shadow holds one at another alignment, because it is the newer;
- otherwise, when the shadow holds a lock and the search runs in that word,
  the shadow takes over: the word's code-groups leave at the shadow's
  alignment and open a new burst;
- with neither, the search simply goes on.

A burst whose /I/ begin after the code-group that lost lock, with ``i_sd``
high from its first /I/ to its start, is therefore locked and has its first
start found with the least ``SYNC_TIME_1G`` of 4 TQ. Its first K28.5 can end
in ``w`` itself, its third ends in ``w + 3`` or later and its /S/ begins in
``w + 5`` or later. Its /I/ before the takeover are not passed on. When
``i_sd`` is low for a word in between, the burst can only be locked on three
/I/ after that word, as one that begins there. With 4 TQ of /I/ that needs
its second /I/ to begin after the low word, and otherwise the burst is
missed like any burst whose start is not found.

A lock that no examined word follows (a pulse or a fall of ``i_rate1g`` in
the next cycle) is a burst with nothing in it, and no ``burst_end`` is sent
for it. While ``i_rst_n`` is low nothing leaves, and the words in flight are
lost without a count.

The frame context ``us1g_ctx_t`` is 47 bits:

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bits
     - contents
   * - ``llid``
     - 8
     - the window's link index
   * - ``disc``
     - 1
     - discovery window
   * - ``start``
     - 37
     - arrival of the first UI of this frame's start at the pins,
       ``{tq, fifth, ui}`` (32, 3, 2)
   * - ``fec``
     - 1
     - FEC frame

The LLID state at acceptance is applied here and needs no field: a burst in
the window of an inactive LLID is discarded at its first start, so every
frame that leaves was accepted under an active LLID. The PCS errors leave as
``bad`` with ``last`` and are used up by ``bat_us1g_fec``, which rolls such a
frame back at its last byte and reports it as a coding drop. The context
passes ``bat_us1g_fec`` unchanged, and the decoder's verdict reaches
``bat_us1g_mac`` as ``bad`` on the frame's last byte.

bat_us1g_fec
------------

The unit stores every frame, decodes FEC frames, and reads frames out in
arrival order with their corrections applied. Plain frames go through the
same buffer so that order holds.

.. list-table::
   :header-rows: 1
   :widths: 18 8 22 52

   * - port
     - dir
     - type
     - meaning
   * - ``i_byte``
     - in
     - ``us1g_byte_t [2]``
     - frame bytes, ``o_byte`` of ``bat_us1g_pcs``
   * - ``i_ctx``
     - in
     - ``us1g_ctx_t``
     - the frame's context, valid with ``first``
   * - ``o_byte``
     - out
     - ``us1g_fec_byte_t [2]``
     - frame bytes from preamble byte 1 to the last FCS byte, corrected,
       with ``valid``, ``data``, ``first``, ``last`` and ``bad`` (a
       codeword of the frame failed, valid with ``last``)
   * - ``o_ctx``
     - out
     - ``us1g_ctx_t``
     - the frame's context as it arrived, valid with ``first``
   * - ``o_code_drop``
     - out
     - ``us1g_drop_t``
     - ``valid``, ``llid`` and ``disc`` of a frame dropped for ``bad``, to
       ``bat_us_mac`` (``i_code1g``)
   * - ``o_evt``
     - out
     - ``us1g_fec_evt_t``
     - 3 bits of pulses, bit 0 ``EV_FEC1G_CW_CORR``, bit 1
       ``EV_FEC1G_CW_FAIL``, bit 2 ``EV_US1G_BUF_DROP``
   * - ``o_sym1g``
     - out
     - 4 bits
     - symbols corrected, 1 to 8 with ``EV_FEC1G_CW_CORR`` and zero in every
       other cycle

``us1g_fec_byte_t`` holds ``valid``, ``data``, ``first``, ``last`` and
``bad`` in that order (12 bits), and ``us1g_drop_t`` holds ``valid``,
``llid`` and ``disc`` (10 bits). In both byte ports element ``[0]`` is slot
0, and the slots are packed as at the output of ``bat_us1g_pcs``: slot 0
holds the earlier byte, slot 1 is valid only with slot 0, a cycle holds
bytes of one frame only, and ``first`` is always in slot 0. ``o_evt`` and ``o_sym1g`` go to
``bat_stats_port``, which adds them to ``FEC1G_CW_CORR``,
``FEC1G_CW_FAIL``, ``US1G_BUF_DROP`` and ``FEC1G_SYMBOLS``. The unit drives
no ``evt_vec_t``.

Input. Frame bytes are written to the frame buffer, a circular ``bat_ram_2p``
of 2,048 x 16 (4,096 bytes), two bytes to a word, each frame from an even
byte address. Parity bytes are not stored. A frame is written as it
arrives and decided at its last byte:

- A frame whose last byte has ``bad`` is rolled back and reported on
  ``o_code_drop``, and ``bat_us_mac`` counts it in ``US_CODE_DROP``. This
  takes precedence over the next case.
- A frame that would overwrite bytes not yet read, or finds the frame
  queue full at its end, is rolled back and counted in
  ``EV_US1G_BUF_DROP``.
- Every other frame is committed into the frame queue (32 entries of
  context, start address and length ``m``).

``o_code_drop`` and ``EV_US1G_BUF_DROP`` come exactly one cycle after the
cycle in which the frame's last byte is on ``i_byte``. A byte that arrives with
no frame open (the PCS never sends one) starts a frame of its own with the
previous frame's context, so a stray carrier of ``last`` never rolls back a
frame that was already decided.

Check bytes. An RS(255,239) encoder re-encodes each block's data bytes as
they arrive, two a cycle, and keeps the 16-byte remainder of each block of
the frame being received (9 entries in flops, the most a frame of 2,007
protected bytes has). A block boundary can fall between the two bytes of a
cycle, and the encoder then closes one remainder and opens the next in that
cycle. As each parity byte arrives it is XORed with the remainder byte of
the same index. The 16 results are the block's check bytes, zero for a
block received without error. They are the remainder of the received block
by the generator, so they have its 16 syndromes. The block's data never
has to be read back from the buffer, because its parity and its check bytes
arrive together. Only bytes with ``parity`` set are parity bytes, so a zero
byte that carries ``last`` never completes a block.

The blocks of an FEC frame whose data end with ``m`` under 71 (a frame under
64 bytes, which the PCS marks bad) are not handed to the core. Their parity
bytes pass through unused, and nothing is decoded or counted for them. The
unit knows ``m`` from its byte count at ``data_last``, before the first
parity byte arrives. Without this rule, back-to-back frames of one byte
would bring a codeword every 25 cycles, and the core would fall behind.

Decoder core. ``bat_us1g_fec_dec`` takes each block's check bytes as one
run and returns one record per block:

.. list-table::
   :header-rows: 1
   :widths: 18 8 14 60

   * - port
     - dir
     - type
     - meaning
   * - ``i_valid``
     - in
     - 2 bits
     - check bytes in the slots, slot 0 the earlier
   * - ``i_data``
     - in
     - 2 x 8 bits
     - check bytes
   * - ``i_start``
     - in
     - 1 bit
     - the first byte of the cycle opens a block
   * - ``i_last``
     - in
     - 1 bit
     - the last byte of the cycle ends it
   * - ``i_length``
     - in
     - 8 bits
     - ``k``, the block's data bytes (1 to 239), with ``i_start``
   * - ``i_tag``
     - in
     - 11 bits
     - frame number (7 bits) and block index (4 bits), with ``i_start``
   * - ``i_abort``
     - in
     - 1 bit
     - ends the open run without a block, in a cycle without bytes
   * - ``o_valid``, ``o_corr``, ``o_tag``
     - out
     - 1 bit, ``us1g_corr_t``, 11 bits
     - one cycle per decoded block, with its record and tag
   * - ``i_ready``
     - in
     - 1 bit
     - the correction store has a free entry; stage 2 holds its record
       while it is low
   * - ``o_queue_level``
     - out
     - 4 bits
     - entries in the codeword queue

A run is exactly 16 bytes, up to two a cycle, and a cycle holds bytes of one
block only. Cycles without bytes may fall inside a run. The unit realigns
the check bytes so that each block starts in slot 0 and hands the last one
to the core at most 2 cycles after its parity byte was on ``i_byte``. The
core puts the block into the codeword queue (8 entries of syndromes, ``k``
and tag) in the cycle after the run's last byte, so a block enters the queue
at most 3 cycles after its 16th parity byte. Records leave in the order of
the runs. The syndrome stage takes ``k`` from ``i_length`` and does not
count the run, because the run holds only the check bytes. ``i_abort``
clears the syndrome stage's partial sums, nothing of the run enters the
queue and no record leaves for it. The next run can start in the cycle
after. The queue cannot overflow on any line (Budgets), so the core has no
loss output, and an assertion checks that ``o_queue_level`` never passes 7.

The frame number counts FEC frames as their first byte arrives, modulo 128.
The unit keeps the tags of the blocks it has handed to the core in order
and matches each record with the oldest. Because 128 short FEC frames can
bring a frame number round again while records of the first are still in
the store, the store's count of the newest frame's records restarts at
each FEC frame's first byte, and records are matched by position in the
list, never by frame number alone. Every block of a frame with ``m``
of 71 or more whose 16 parity bytes have all arrived is decoded and counted,
whatever then happens to its frame, and its 16th parity byte may itself
carry ``last`` with ``bad``. When a frame is rolled back, its records
already in the correction store are removed, and its records still in the
core are counted and dropped as they leave. A frame that ends inside a block's parity, by its burst or at the
limit, leaves that block incomplete. The unit raises ``i_abort`` in the
cycle after it has handed the core the block's last check byte, at most 3
cycles after the frame's last byte was on ``i_byte``, and removes the
block's tag from its list. That block is neither decoded nor counted, and
it takes no time of the solver. A frame that ends before its first parity
byte, and a frame with ``m`` under 71, has no run open and needs no abort.

Solver. Stage 1 solves the key equation by the inversionless
Berlekamp-Massey algorithm, 16 iterations. Stage 2 runs Chien search over
the ``k + 16`` transmitted positions and Forney at 8 positions a cycle. Each
stage takes at most 48 cycles per codeword, not counting the cycles in which
stage 2 holds a finished record because the correction store is full, and stage 1 starts a codeword at
most once in 48 cycles, also when it finishes sooner. The budgets below
assume that pace. A codeword passes when the locator degree equals the
number of roots found and every root lies in a transmitted position.
``EV_FEC1G_CW_CORR`` or ``EV_FEC1G_CW_FAIL`` pulses exactly one cycle after
the cycle in which stage 2 hands over the record (the core's ``o_valid``),
with ``o_sym1g`` in the same cycle. A codeword
without errors pulses neither. Seen at the ports, the events come in the
order of the blocks, and the event of a block that is read comes before its
first byte leaves.

Stage 2 hands each codeword's result to the correction store (16 codewords
in flops) as one record:

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - field
     - bits
     - contents
   * - ``verdict``
     - 2
     - no error, corrected or failed
   * - ``count``
     - 4
     - corrections, 0 to 8, parity included
   * - ``position``
     - 8 x 8
     - offset of each correction in the block, 0 to ``k - 1`` for data and
       ``k`` to ``k + 15`` for parity, in ascending order
   * - ``value``
     - 8 x 8
     - error value to XOR into the byte at the same index

Stage 2 searches from the last parity byte backwards and lists the pairs in
ascending position, so the read side compares only the next two pairs with
the two bytes it reads in a cycle. A failed codeword's record has ``count``
zero and corrects nothing.

Readout. The head of the frame queue is read at two bytes a cycle. A plain
frame is read once committed. Block ``j`` of an FEC frame is read once its
record is in the store, and the corrections of a passing codeword are XORed
into its bytes as they leave. Parity corrections are counted and dropped. A
read cycle can take the last byte of one block and the first of the next,
so the read side holds the records of both. A record is freed when its
block's last byte has been read. The next frame starts in a new cycle, so a
frame of odd length leaves slot 1 empty in its last cycle. There is no
ready. The read waits at a block boundary only for a record that is not in
the store yet, which the budgets below rule out, but ``bat_us1g_mac`` must
still accept cycles without bytes inside a frame.

Every frame that leaves has its last byte on ``o_byte`` at most 1,040
cycles after the cycle in which its last byte (for an FEC frame, its last
parity byte) was on ``i_byte``.

Reset. ``i_rst_n`` empties the queues, the store, the remainders, the core
and the buffer pointers, so nothing from before the reset is read. The RAM's
contents are never read before they are written.

Budgets
~~~~~~~

All figures are for back-to-back frames of 64 to 2,000 bytes with the
shortest gap, at 1.6 code-groups a cycle. Times are counted at ``i_byte``.

- Solver. The shortest FEC frame, 64 bytes, takes 102 code-groups, 1,020 UI
  or 63.75 cycles, and brings one codeword. Every longer frame brings fewer
  codewords per cycle (a frame of ``m = 240`` brings two in 288 code-groups,
  90 cycles each, and one of 2,000 bytes nine in 2,166, 150 cycles each). At
  48 cycles a stage the solver gains 15.75 cycles on every minimum frame.
  Shorter FEC frames bring no codeword. A line that breaks the gap, with each
  start at the first even position after the last parity byte, still takes
  90 code-groups (56.25 cycles) for a frame of ``m = 71``, more than a
  stage.
- Codeword queue. A 2,000-byte FEC frame completes its 9 codewords 16
  code-groups (10 cycles) apart. When the 9th completes, 80 cycles after the
  first, stage 1 has taken two (at 0 and 48), so 7 wait. The next frame's
  codeword completes at least 63.75 cycles later, by when stage 1 has taken
  at least one more, so the queue never exceeds 7 and 8 entries suffice.
  Behind this frame the minimum frames find stage 1 busy until the 20th,
  whose codeword completes 80 + 20 x 63.75 = 1,355 cycles after the first
  codeword, against stage 1 free at 48 x 28 = 1,344. On a line that breaks
  the gap the next codeword still completes at least 56.25 cycles later, so
  the bound holds on any line while stage 2 does not wait for the
  correction store (below).
- Delay. Block 0 of that frame is decoded 3 + 48 + 48 = 99 cycles after its
  last parity byte, its first byte leaves within 4 cycles of the record,
  and its 2,007 bytes take 1,004 cycles. Block ``j`` is decoded at most
  ``99 + 48 j`` cycles after block 0's parity, before the read reaches it at
  ``103 + 119.5 j``, so the read never waits. Block 0's parity ends 80
  cycles before the frame's last byte, so the last byte leaves at most
  1,026 cycles after it, within the 1,040 above. With the PCS's 8 cycles
  and ``bat_us1g_mac``'s 4, the outcome comes at most 1,052 cycles after the
  last code-group, under the 1,100 of the interface specification. The
  frames behind it wait less, because each arrives 63.75 or more cycles
  later and is read in 36.
- Remainders. A frame's parity follows all of its data and comes before
  the next frame's data, so the 9 entries serve one frame at a time.
- Frame buffer. The buffer holds most when the 2,000-byte frame's read
  starts, 23 cycles after its last byte: its 2,007 bytes and at most 37
  bytes of the next frame, 2,044 bytes. Its read then runs at 2 bytes a
  cycle against at most 1.6 arriving, so the level falls. One padding byte
  per stored frame adds at most 32. The 4,096 bytes leave room for one more
  maximum frame.
- Frame queue. A 1,026-cycle wait holds the 2,000-byte frame and at most
  20 minimum frames that arrive in it (plain frames of 84 code-groups, 52.5
  cycles each), so 32 entries suffice.
- Correction store. At most 16 codewords are decoded and not yet read, for
  any stage times up to 48 cycles. The most wait behind a plain 2,000-byte
  frame. Its 2,007 bytes take 1,004 cycles to read, while 64-byte FEC frames
  behind it complete a codeword every 63.75 cycles, and with fast stages 16
  records are in the store before the first of them is read. Behind a
  2,000-byte FEC frame the figure is 15, and 14 when both stages take 48
  cycles. The 16 entries therefore suffice, and stage 2 never waits for an
  entry on a line that keeps the gap.
- A line that breaks the gap can bring 18 records behind the plain frame.
  Stage 2 then waits for a free entry and holds stage 1 meanwhile. The wait
  always ends, because records are written and freed in block order, so a
  full store holds the record that the read needs next.
- Back-to-back 2,000-byte FEC frames take 1,353.75 cycles each and are read
  in 1,003.5, and plain frames of 2,000 bytes take 1,262.5 cycles, so no
  mix builds a backlog beyond one maximum frame.

Assertions check the queue and buffer bounds above, that no record is
written to a full store, and that no stage takes more than 48 cycles.
``us1g_fec_budget`` checks that stage 2 never waits on a line that keeps the
gap, and runs lines that break it against the queue assertion.

bat_us1g_mac
------------

The unit checks and delivers 1G frames as ``bat_us_mac`` does at 10G, from
the bytes and context of ``bat_us1g_fec``. It checks the preamble CRC-8 over
bytes 2 to 6, the LLID in bytes 5 and 6 against the context's LLID (or the
broadcast LLID when ``disc`` is set) and the FCS, computed 16 bits a cycle,
in that order. The first failure drops the frame and is reported on
``o_out1g`` with its reason. A frame with ``bad`` is handled as a frame with
a decoder mark at 10G.

MPCP frames leave as ``o_msg1g`` pulses to ``bat_us_mac``, with ``rate_1g`` set
and the RTT formed from the context's ``start`` and the frame's timestamp as
the interface specification states (1.25 Gb/s upstream, Timestamps and RTT).
Client frames are packed from DA to the end of the payload into 128-bit beats
and written to the unit's own output FIFO (``bat_ram_2p``, 256 beats), and
committed at their end. MPCP frames never enter the FIFO. A client frame
that does not fit is rolled back and reported as ``US_OVERFLOW_DROP``. The
FIFO's read side is ``o_us1g_beat`` (data, keep, last, link index, error)
with valid and ready, and ``o_us1g_frame`` is high while it holds a
committed frame.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - port
     - dir
     - type
     - meaning
   * - ``i_byte``
     - in
     - ``us1g_fec_byte_t [2]``
     - frame bytes from preamble byte 1 to the last FCS byte, ``o_byte`` of
       ``bat_us1g_fec``
   * - ``i_ctx``
     - in
     - ``us1g_ctx_t``
     - the frame's context, ``o_ctx`` of ``bat_us1g_fec``, valid with
       ``first``
   * - ``o_out1g``
     - out
     - ``us1g_out_t``
     - one pulse for every frame: ``valid``, ``reason``, the context's
       ``llid`` and ``disc``, and ``marked`` (the frame had ``bad``), to
       ``bat_us_mac`` (``i_out1g``)
   * - ``o_msg1g_valid``
     - out
     - 1 bit
     - pulse with each parsed MPCP message, to ``bat_us_mac``
       (``i_msg1g``)
   * - ``o_msg1g``
     - out
     - ``mpcp_msg_t``
     - the message, valid with ``o_msg1g_valid``
   * - ``o_us1g_beat``
     - out
     - ``us1g_beat_t``
     - FIFO head: ``data`` (byte 0 in [7:0]), ``keep``, ``last``, ``link``
       (the context's LLID), ``disc`` and ``err`` (with ``last``)
   * - ``o_us1g_beat_valid``
     - out
     - 1 bit
     - a beat of a committed frame is offered
   * - ``i_us1g_beat_ready``
     - in
     - 1 bit
     - the beat is taken when both are high
   * - ``o_us1g_frame``
     - out
     - 1 bit
     - the FIFO holds a committed frame not wholly taken

``us1g_out_t`` holds ``valid``, ``reason`` (3 bits), ``llid``, ``disc`` and
``marked`` in that order (14 bits). The reason says what ``bat_us_mac``
counts for the frame:

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - value
     - reason
     - meaning and count
   * - 0
     - ``OUT1G_CLIENT``
     - committed to the FIFO. Nothing is counted here, ``US_FRAME`` and
       ``US_FEC_MARKED`` follow when the client takes the last beat.
   * - 1
     - ``OUT1G_MPCP``
     - a REPORT, REGISTER_REQ or REGISTER_ACK left on ``o_msg1g`` in the
       same cycle. It is counted when ``bat_us_mac`` offers it.
   * - 2
     - ``OUT1G_CRC8``
     - ``US_CRC8_DROP``
   * - 3
     - ``OUT1G_LLID``
     - ``US_LLID_DROP``
   * - 4
     - ``OUT1G_FCS``
     - ``US_FCS_DROP``, also when ``marked``
   * - 5
     - ``OUT1G_MPCP_DROP``
     - ``US_MPCP_DROP`` for an MPCP frame with another opcode or with
       ``marked``. The link counts ``US_FEC_MARKED`` when ``marked`` is set
       and ``MPCP_DROP`` otherwise, as at 10G.
   * - 6
     - ``OUT1G_OVERFLOW``
     - ``US_OVERFLOW_DROP``, a client frame that passed every check and did
       not fit in the FIFO

The message carries ``kind`` from the opcode, the context's ``llid`` and
``disc``, ``mac`` from SA, ``rate_1g`` set and the fields of its opcode
(``report`` from offset 22, ``flags`` from offset 20, ``pending`` from
offset 21 and ``port`` from offset 21). Every other field is zero. ``rtt``
is the low 16 bits of the rounded arrival of ``start`` less the timestamp
at offset 16. The arrival is ``start.tq``, plus one when 4 ``fifth`` +
``ui`` is 10 or more, so a start 9 UI past a TQ rounds down and one 10 UI
past rounds up. Note that ``time_round`` and ``ltime_round`` of the package
must not be used here, because they would round a start of ``fifth`` 2 and
``ui`` 2 down.

A beat's ``keep`` is all ones except on the last beat of a frame, where it
has its low ``n`` bits set for ``n`` bytes.

The merge in ``bat_us_mac`` relies on these cycle relations:

- ``o_out1g`` is valid exactly 4 cycles after the cycle in which the frame's
  last byte is on ``i_byte``. Frames arrive at least 36 cycles apart, so
  outcomes are at least 36 cycles apart as well.
- ``o_msg1g_valid`` pulses in the cycle of the frame's ``OUT1G_MPCP``
  outcome and never otherwise. There is no ready.
- A frame with ``OUT1G_CLIENT`` is committed in the cycle after its
  outcome, and ``o_us1g_frame`` is high from that cycle until the cycle
  after the one in which the last beat of the last committed frame is
  taken.
- Beats of a frame are offered only once the frame is committed, so
  ``o_us1g_frame`` is high whenever ``o_us1g_beat_valid`` is. A frame's
  first beat is offered at most 2 cycles after its commit, or after the
  cycle in which the last beat of the frame before it is taken, whichever
  is later. Every other beat is offered no later than the cycle after the
  beat before it is taken. While ``i_us1g_beat_ready`` is high the beats of
  committed frames therefore leave in consecutive cycles.
- A beat that is offered stays offered and unchanged until it is taken.
  ``o_us1g_beat`` is undefined while ``o_us1g_beat_valid`` is low.

Packing. The bytes from DA on enter the CRC and a packer, which holds a full
beat back until more than an FCS follows it, so the frame end always builds
the last beat. When the last client bytes of a frame make two beats, the
second is written in the cycle after the first. A beat of a client frame
that finds the FIFO full marks the frame, and the frame is dropped as
``OUT1G_OVERFLOW`` at its end if it passes the checks. Every frame that is
not committed is rolled back, so the next frame starts where the dropped one
did. The FIFO takes at most one write a cycle. A frame end writes 3 and 4
cycles after its last byte, and the next frame writes its first beat no
sooner than 14 cycles after its preamble byte 1, so the two never meet.

A frame with EtherType 0x8808 is never written to the FIFO and never
marked. Its EtherType is complete with the 21st byte from preamble byte 1,
and a first full beat cannot be written before the 28th. Its outcome is
therefore ``OUT1G_MPCP`` or ``OUT1G_MPCP_DROP`` whatever the FIFO level, so
a REGISTER_ACK or REPORT is never lost to a stalled client.

The 256 beats count every beat of a committed or open frame that the client
has not taken, including those already read into the 4-entry stage in front
of ``o_us1g_beat``. With the client stalled, a frame is committed exactly
when its beats and those already held come to 256 or fewer, so the 257th
beat overflows.

Reset. ``i_rst_n`` empties the FIFO, ends the open frame and discards every
frame whose outcome has not left. No outcome or message leaves for them.

bat_disc
--------

bat_disc owns the LLID states (flops), the free list (flops, 256 x 8), the ONU
MAC and last-seen RAMs and the quarantine FIFO. Its LLID-state pipeline, with
its slot order, stalls and forwarding, is specified in the protocol model note
(MPCP protocol models). The handshake is that of the architecture, with these
rules:

- Discovery windows follow ``DISC_PERIOD`` and ``DISC_EN`` as the register
  table of the interface specification gives. The unit keeps the TQ count of
  the cycle in which it loaded its last discovery request and a due flag.
  The flag is set in the cycle after the time since that load reaches
  ``DISC_PERIOD``, and in every cycle of the reset hold. A request is loaded
  while the flag and ``DISC_EN`` are set and ``o_disc_hold`` is low, and the
  load clears the flag ahead of a set in the same cycle, so a period is
  never counted twice.
- ``o_disc_hold`` is high for ``O`` plus 6,400 TQ after the sweep, with ``O``
  the timeout that discovery applies (interface specification, Registers,
  ``ONU_TIMEOUT``). The 6,400 TQ cover the longest one-way delay with Lds,
  because a GATE sent just before the reset can still restart an ONU's timer
  when it lands. ``O`` is registered one cycle after ``i_cfg``, and the
  sweeper, the quarantine and the hold all take it from that register.
- The REGISTER_ACK grant (its length is given under Upstream rates below)
  is requested only after ``i_reg_sent_valid`` for that LLID's REGISTER.
  ``i_place_valid`` reports the placed window. With no REGISTER_ACK by the
  window's end plus 1,000 TQ (3,000 TQ for a 1G LLID) the LLID is
  deregistered.
- Every REPORT and REGISTER_REQ from an LLID refreshes its last-seen time, and
  every REPORT's RTT is written to the RTT RAM through ``o_rtt_wr`` so that
  windows placed later follow a drifting fiber.
- Deregistration sends a REGISTER with the deregister flag and puts the LLID in
  quarantine until ``now + max(min(i_horizon, 2^27 - 2^14), O) + 6400``, for
  the same reason. An LLID is released
  only after its deregister REGISTER has been queued.
- An MPCP timeout deregisters an LLID between ``O`` and ``O`` + 13,200 TQ
  after its last MPCPDU. A missing REGISTER_ACK
  deregisters it between 1,000 and 9,100 TQ after the window end. A refused
  REGISTER_ACK, or one that echoes another port, deregisters the LLID at once.
- A REGISTER_REQ during the reset hold is dropped without a count.
- A missed REGISTER_ACK window is found by its deadline, which also covers
  an ACK lost inside a burst, so the unit takes no missed-window report.

Upstream rates. The unit keeps two more bits per LLID in flops, ``rate_1g``
and ``fec``, and drives them as ``o_llid_rate_1g`` and ``o_llid_fec`` (256
bits each) to ``bat_grant`` and ``bat_dba``. LLID_STATE reads them as bits 2
and 3 through the host window.

- A REGISTER_REQ that takes an LLID sets ``rate_1g`` to the ``rate_1g`` of
  its message (the rate of the window it arrived in, from ``bat_us_mac``)
  and ``fec`` to ``rate_1g`` and ``CTRL.FEC_1G`` in that cycle. Both are
  written in the same cycle as the state, so no reader sees the new state
  with the old bits. They clear when the LLID returns to FREE and at
  ``i_rst_n``, and hold through REGISTERED and QUARANTINE.
- Each REGISTER descriptor carries the rate and ``fec`` of its LLID, except
  a deny, which carries the rate of its REGISTER_REQ and ``fec`` clear.
- A discovery request carries ``rate_1g`` in ``grant_req_t``. The unit
  keeps a flag that its last discovery request was for 10G ONUs, clear
  after ``i_rst_n``. With ``DISC_RATE`` 2 it asks for 1G when the flag is
  set and for 10G otherwise, and with 0 or 1 it asks for that rate. Every
  discovery request updates the flag. ``DISC_RATE`` is read in the cycle the
  request is loaded.
- The discovery request's length is formed from ``i_cfg`` in the same
  cycle: ``max(disc_len, min(laser_on + sync_time + 7, 65535))`` for 10G
  and ``max(disc_len, laser_on_1g + sync_time_1g + 51)`` for 1G.
- The REGISTER_ACK request's length is formed from ``i_cfg`` in the cycle
  the request is loaded: ``max(ack_len, min(laser_on + sync_time + 11,
  65535))`` for a 10G LLID and ``max(ack_len, laser_on_1g + sync_time_1g +
  R1)`` for a 1G LLID, with ``R1`` 84 or 102 by its ``fec`` bit. The
  deadline of a 1G LLID's REGISTER_ACK window is its end plus 3,000 TQ
  instead of 1,000 TQ, so a missing 1G REGISTER_ACK deregisters it between
  3,000 and 11,100 TQ after the window end.

bat_dba
-------

The allocator runs one pass at each cycle boundary and sends its grants to
``bat_grant`` as requests on the ``dba`` port. The rules that decide each
grant are in the interface specification (Allocation). This section gives the
pipeline that applies them and the contract with the neighbouring units. A
pass streams the LLIDs through three phases, one LLID per cycle in each.

Boundaries. The first boundary is the first cycle after the sweep. A boundary
latches ``DBA_CYCLE``, the burst overheads, ``GATE_LEAD``, ``DBA_POLL``,
``ONU_TIMEOUT``, ``i_horizon``, ``i_llid_registered`` and the TQ count of
``localTime``, and the next boundary is the first cycle whose TQ count is at
or past the latched count plus the latched cycle. ``i_horizon`` is registered
in bat_grant, so the latched horizon is that of the cycle before the
boundary. A boundary that comes while a pass is still running waits for it to
end, and the new pass then latches its values in the first cycle with no pass
running. The pass length bound keeps this from happening at any
``DBA_CYCLE`` that the registers accept. A cycle whose TQ count is before the
last boundary's is also a boundary. This never happens while ``localTime``
runs, but a ``localTime`` that is moved (a testbench preset) then starts a
pass at once instead of waiting for the old boundary time to come round.

Phases. With ``b`` the boundary cycle and ``s`` the pass's first LLID:

- Scan. LLID ``(s + i) mod 256`` is read in cycle ``b + 1 + i``. Its demand
  is formed in three cycles, ``F(gb)`` and ``F(q)`` come from two
  ``bat_dba_size`` pipelines 11 cycles later, and the guaranteed decision
  is taken 15 cycles after the read, one LLID per cycle in rotation order.
  The applied configuration and the eligibility are written back 2 cycles
  after the read, the credit and stamp at the decision. Each served LLID is
  appended to the served list with its footprint and unmet excess. The scan
  ends in cycle ``b + 273``.
- Excess rounds. Each round streams the served list once: a setup cycle that
  forms the share, one cycle per entry and 4 cycles to drain. Four rounds of
  ``n`` served LLIDs take at most ``4 (n + 5)`` cycles.
- Greedy and issue. One more stream over the list hands out the remainder in
  rotation order and pushes each final grant into an 8-deep grant queue. A
  list entry is read only when the queue has room for it and for every grant
  still in the pipeline. The head of the queue is offered to ``bat_grant``.

Pass length. While ``i_req_ready`` is high a pass offers its last request at
most 1,582 cycles after its boundary (256 served LLIDs, four rounds, one
split grant), and every cycle in which a request is offered and not taken
adds at most one cycle. An assertion checks 1,600 cycles less those waiting
cycles. At the top level ``bat_grant`` takes an allocator request only as
fast as ``bat_ds_mac`` takes GATEs. In ``dba_many_llids`` (256 LLIDs, up to
255 grants a pass) the last request of a pass was taken at most 2,009 cycles
after its boundary, inside the 4,096 cycles of the interface specification
(Numbers) and far below the shortest cycle of 15,625 TQ (19,531 cycles).

Division. ``T(b)`` uses two ``bat_dba_recip`` units, one dividing by 27 and
one by 5. Each multiplies by ``floor(2^21 / d)``, which gives the quotient or
one less for every 21-bit input, and corrects it by comparing the remainder
with ``d``. It takes one input per cycle and its ``o_valid`` follows
``i_valid`` by 4 cycles: two for the product, one for the remainder estimate
and one for the correction. ``bat_dba_size`` adds 91 and 299 to ``b`` and
shifts by 3 to get ``D`` and ``D + 26``, divides by 27, forms
``2 (D + 4C + 2) + 4``, divides by 5 and adds the four burst overheads, in 11
cycles.

Widths. The largest wanted byte count is ``128 x 32767 = 4,194,176``
(22 bits, 23 with the rounding constants added). Its ``D`` is 524,283, its
``2 (D + 4C + 2) + 4`` is 1,203,918 (21 bits) and ``T`` is 240,783 TQ, so a
footprint with the largest burst overheads still fits 19 bits. Credit is at
most ``3 Gb``, and credit plus ``Gb`` at most 16,776,704, which fits 24 bits.
Capacity, pass footprints and grants stay below 2^17.

1G LLIDs. The boundary latches ``LASER_ON_1G``, ``SYNC_TIME_1G`` and
``LASER_OFF_1G`` with the 10G overheads. The scan reads the LLID's bits of
``i_llid_rate_1g`` and ``i_llid_fec`` in the cycle it reads the LLID. They
cannot change during a pass for an LLID that was REGISTERED at its boundary,
because an LLID spends at least 6,400 TQ in quarantine before it can be
taken again, more than a pass lasts. ``bat_dba_size`` forms ``F1(b)`` beside
``F(b)`` as ``(b + R1 + 1) >> 1`` plus the four 1G overheads
(``LASER_ON_1G``, ``SYNC_TIME_1G``, ``LASER_OFF_1G`` and ``GUARD``), held at
``2^19 - 1``, and delays it to the same 11 cycles. The rate bit travels
with the LLID and picks ``F1`` or ``F`` at the output, so the later phases
see one footprint and do not know the rate, apart from the served list,
which keeps the rate so that a 1G LLID's grant and split take ``OG1`` in
place of ``OG``. No reciprocal unit is
used for a 1G LLID. The allocator's request carries no rate, because
``bat_grant`` reads the LLID's rate itself.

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
     - 256 x 40
     - guaranteed credit (24 bits, at most 3 Gb) and last-grant stamp
       (16 bits)
   * - REPORT
     - ``bat_dba_rpt``
     - 256 x 32
     - queued bytes of the latest REPORT, with a present flag per LLID in
       flops
   * - served list
     - ``bat_dba_excess``
     - 256 x 45
     - LLID, rate, footprint (17 bits) and unmet excess (19 bits) of each
       served LLID in rotation order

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
REPORT table, setting the LLID's present flag. ``o_rpt_ready`` is low in reset,
in the sweep and while the FIFO is full. A REPORT for an LLID that is not
REGISTERED when it is dequeued is dropped and counted in ``DBA_RPT_DROP``.
With an empty FIFO a REPORT taken in cycle ``t`` is written in cycle
``t + 1``, unless the scan reads its LLID in that cycle, when it waits one
cycle.

A REPORT meeting the pass. Every pass reads each LLID's REPORT and a grant
leaves it in place. A REPORT written before the cycle in which the scan reads
its LLID is used by the pass, and one written later by the next pass. An LLID
with its present flag clear reads as zero bytes.

Clearing. When the scan reads an LLID that was not REGISTERED at the
boundary, it clears the present flag in the read cycle instead of writing
zero to the table, because the write port belongs to the REPORT queue. A
REPORT written after that read sets the flag again and counts for the next
pass.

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
pass finds it not REGISTERED, so its credit becomes zero and its REPORT is
cleared, and its next eligible pass polls it. REPORTs for it are dropped
while it is not REGISTERED.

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
pass left an LLID out or trimmed its first LLID. That pulse sets
``IRQ_STATUS.DBA_OVERLOAD``.
``o_rpt_drop`` counts dropped REPORTs and wraps at 2^32.

bat_grant
---------

bat_grant takes requests from bat_disc first, then the allocator, then the host
FIFO, and places each at
``A = max(next_free, now + GATE_LEAD + RTT + 200, now + LEAD + 6)``
(RTT zero for discovery). 200 TQ bounds the GATE queue's drain time, and the
last term is explained under Earliest arrival below. The window
ends at ``A + len`` (``A + len + 12512`` for discovery) and ``next_free``
becomes that end plus the gap ``G`` below. Whenever ``next_free`` falls behind
``now`` it is moved up to ``now``, so a stale value never looks like a future
time after a long idle period. ``o_horizon`` is ``next_free - now``. One
request is taken per cycle, and ``now`` in the placement rule is ``localTime``
one cycle after the request is taken. ``o_horizon`` is registered and zero
when ``next_free`` is not ahead of ``now``.

Each window is appended to the expected-arrival list (512 entries in RAM) in
placement order, which is time order. When the list is full no request is
taken. A cancelled GATE marks its windows cancelled before ``bat_us_sync`` pops
them. A cancel that arrives after its windows were popped is ignored. The RTT
RAM (256 x 16, single port) serves the sweep, then ``i_rtt_wr``, then a host
read, then a placement read. Only the first request of a GATE group reads it,
and the other grants of the group are placed with that RTT. A host read is
answered 2 cycles after the request, or 3 when an RTT write meets it.

Each placed window has a rate. A discovery request brings its own
``rate_1g``, and a unicast request of any source takes its LLID's bit of
``i_llid_rate_1g`` from ``bat_disc`` in the cycle the request is taken. All
grants of a GATE group are for one LLID and so have one rate. The rate
picks the gap (below) and the first-arrival offset of the list entry,
``LASER_ON + SYNC_TIME`` for a 10G window and ``LASER_ON_1G +
SYNC_TIME_1G`` for a 1G one, so the entry's ``bd`` field holds the expected
delimiter of a 10G window and the expected first /S/ of a 1G window.
``win_t`` gains ``rate_1g``, and the list RAM grows from 512 x 105 to 512 x
106. ``gate_desc_t`` gains ``rate_1g`` as well, which is the window's rate
for a discovery GATE and zero otherwise.

Gap
~~~

The gap after every window, unicast or discovery, is the ``G`` of the
interface specification (Grant arithmetic),

    ``G = max(LASER_OFF + GUARD, 2 WIN_TOL, WIN_TOL + 4 - LASER_ON - SYNC_TIME, LEAD + WIN_TOL + 7)``

with the third term taken as zero when ``LASER_ON + SYNC_TIME`` is at least
``WIN_TOL + 4``. The unit compares the two sums before it subtracts, so no
register setting makes it underflow. ``LEAD`` is the receiver reset lead in
use, ``max(RX_RESET_LEAD, WIN_TOL + 7)``, which bat_regs forms and passes in
``cfg_t`` (bat_regs). With the 16-bit burst overheads and ``LEAD`` and the
8-bit ``WIN_TOL`` of ``cfg_t``, the four terms are
at most 131,070, 510, 259 and 65,797 TQ, so ``G`` fits 17 bits.

The 7 TQ of the last term come from the receiver reset rule of
``bat_us_sync``. A burst's end cycle starts at most 4/5 TQ after its window
end plus ``WIN_TOL`` (a cut burst ends in the first cycle past that limit,
and an end delimiter ends no later), and the burst holds the reset off for
the 7 cycles after it, 28/5 TQ. The last held cycle therefore starts at most
32/5 TQ after the limit. The next window's pulse comes due in the first
cycle whose ``localTime`` reaches that window's start less
``LEAD``, a whole TQ, and that cycle must come after the last held
cycle, so 32/5 is rounded up to 7.

With ``LEAD`` from bat_regs the last term is at least ``2 WIN_TOL + 14``,
so it always exceeds the second and the third term. Both are kept because
bat_grant takes ``LEAD`` as given, and so that the decoder's spacing
(bat_us_fec, Spacing decoded in full) and the non-overlap rule do not rest
on the receiver reset rule. With the
reset values ``G`` is ``LASER_OFF + GUARD``.

``G`` is a register formed in two stages: the sums ``LASER_OFF + GUARD``,
``LASER_ON + SYNC_TIME``, ``WIN_TOL + 4``, ``2 WIN_TOL`` and
``LEAD + WIN_TOL + 7`` in the first, the compare, difference and
maximum in the second. The delimiter offset ``LASER_ON + SYNC_TIME`` of the
window entry is delayed with it. A request taken in cycle ``c`` is therefore
placed with the values that ``LASER_ON``, ``SYNC_TIME``, ``LASER_OFF``,
``GUARD``, ``WIN_TOL`` and ``RX_RESET_LEAD`` held in cycle ``c - 1``. After
a host write that completes in cycle ``w`` the requests taken in cycles
``w`` and ``w + 1`` still use the old values, and those taken from ``w + 2``
use the new ones. A window's gap is added when that window is
placed, so a write never moves a window already placed, and the first window
placed with the new values follows the last one placed with the old values by
the old gap. ``GATE_LEAD`` and the ``LEAD`` of the earliest arrival are read
in the cycle after the request is taken, with ``now``.

Earliest arrival
~~~~~~~~~~~~~~~~

A request taken in cycle ``c`` reads its RTT in ``c + 1``, where ``now`` is
taken, is placed in ``c + 2`` and is appended to the list in ``c + 3``. On
an empty list the entry reaches ``o_win`` in ``c + 6`` (one cycle to count
it, one to read the RAM, one to register the output), bat_us_sync shows it
as head in ``c + 7`` and can raise its receiver reset pulse from ``c + 8``
on. The pulse must not come due before ``c + 8``, so ``localTime`` in
``c + 7`` must still be before the window start less ``LEAD``. That
``localTime`` is at most ``now + 28/5`` TQ (a fraction of up to 4/5 in
``c + 1`` and six cycles of 4/5), and ``now + 6`` is the least whole TQ
after it, hence the term ``now + LEAD + 6``. The pulse then rises within
3/5 TQ of coming due and ends at most 7 TQ after, no later than the
window's earliest arrival, because ``LEAD`` is at least ``WIN_TOL + 7``.

A window placed behind one that the list still holds becomes the head when
that one is popped, and the gap's last term keeps its pulse due after the
hold of the burst before it. The term costs ``max(0, LEAD + 6 - GATE_LEAD -
RTT - 200)`` TQ of schedule, nothing while ``GATE_LEAD + RTT + 194`` is at
least ``LEAD``, which the reset values meet with 803 TQ to spare. Both
terms before ``now`` is added fit 18 bits.

Schedule busy
~~~~~~~~~~~~~

``o_sched_busy`` tells bat_regs whether a write may raise ``WIN_TOL`` or
``LEAD`` (interface specification, Grant arithmetic). It is the OR of
``i_disc_valid``, ``i_dba_valid``, ``i_host_valid``, a list credit in use
(a request taken in an earlier cycle whose window bat_us_sync has not
popped) and ``i_win_open`` from bat_us_sync. It has no register stage, so it
shows a request in the first cycle it is offered, and every term comes from
a register of its own unit. A request taken in cycle ``c`` holds its list
credit from ``c + 1`` up to its pop cycle, and ``i_win_open`` is high from
the cycle after the pop until bat_us_sync closes the window, so a window
never drops out of it. A cancelled window, and one whose LLID is no longer
REGISTERED, count like any other.

While ``i_place_hold`` is high no request is taken. bat_regs raises it only
in the two cycles after the setup cycle of a raise that it took while
``o_sched_busy`` was low. No GATE group can be open then, because an open
group always has a list credit in use, so the rule that a request joining
a group is taken in the cycle it is offered still holds. An assertion checks
that ``i_place_hold`` never meets an open group. Requests offered during the
hold wait. The allocator's pass-length assertion already leaves out cycles in
which its request waits, and the 2 cycles are well inside the pass bound of
the interface specification.

A 1G window is followed by ``G1 = max(LASER_OFF_1G + GUARD, 2 WIN_TOL,
LEAD + WIN_TOL + 7)`` of the interface specification. ``G1`` and the 1G
first-arrival offset are registers formed in the same two stages as ``G``
and the 10G offset, from the 1G overheads of the same cycle, so a write of
``LASER_ON_1G``, ``SYNC_TIME_1G`` or ``LASER_OFF_1G`` reaches placement with
the timing above. The placed window's rate picks ``G`` or ``G1`` and the
offset in the cycle it is placed, and ``next_free`` becomes its end plus that
gap. The terms are at most 131,070, 510 and 65,797 TQ, so ``G1`` also fits
17 bits. The last term rests on the hold rule of the 1G burst receiver that
the interface specification states (Grant arithmetic), and its 7 TQ are
worked out as for ``G``.

GATE groups
~~~~~~~~~~~

A request with ``last`` clear opens a GATE group. From the next cycle the
arbiter takes requests only from the source that opened the group, until the
group closes. A request from that source joins the group when it is for the
same LLID and is not a discovery request. The group closes with the first of:

- the request that has ``last`` set, or the group's fourth grant,
- a request from its source that cannot join, which is not taken in that cycle,
- for a group of the allocator or of bat_disc, a cycle in which that source
  offers no request,
- for a group of the host, the 8th cycle after its latest request when no
  request has joined in those 8 cycles.

A discovery request always has a GATE of its own. A request that opens a
group is taken only while the expected-arrival list has room for 4 windows
and the GATE FIFO has room for one GATE. Any other request needs room for
its own window and for one GATE, which a request that joins a group always
finds in the room its group reserved. No other source is served while the
group is open, so every request that joins it is taken in the cycle it is
offered, and a close never waits for FIFO room.

While a request that opens a group waits for room, no lower source is
served, because the arbiter picks the highest source that offers a request
before it checks for room. Only a higher source can take room in that time.
Otherwise the room only grows, as ``bat_us_sync`` pops windows and
``bat_ds_mac`` takes GATEs, so the request is taken once there is enough.

The allocator offers the second half of a split grant from the cycle after
the first half is taken and holds it until it is taken, unless it withdraws
it because the LLID's REGISTERED bit fell (bat_dba, Requests). Both halves
therefore go out in one GATE, taken in consecutive cycles, whatever bat_disc or
the host offers around them and however full the list is. A withdrawn second
half closes the group with the first half alone, and that GATE then follows
the cancel rule of ``bat_ds_mac``. bat_disc always sets ``last``. The host
writes the grants of a group one APB access at a time, so its groups keep the
8-cycle timeout, and a host group cut by the timeout goes out as what it has.

A group is open from the cycle after its first request is taken up to and
including the cycle in which it closes. That is at most 3 cycles for a group
of the allocator or of bat_disc (1 cycle for a split grant) and at most 24
cycles for a group of the host (three joins, each within 8 cycles). A request
from bat_disc therefore waits at most 24 cycles for an open group, the
allocator at most 24 and the host at most 3, besides the waits for list and
GATE FIFO room and for higher sources that apply to every request. An
assertion at the end of the unit checks both limits.

bat_regs
--------

bat_regs implements the register map of the interface specification. It owns
the configuration (``o_cfg``), the LLID_CFG and LLID_REPORT RAMs, the host grant
FIFO, the interrupt and the APB slave. RAM windows of other units go out on
``o_disc_host`` (``sel`` 0 ONU_MAC_LO, 1 ONU_MAC_HI, 2 LAST_SEEN, 3
LLID_STATE), ``o_grant_host`` (``sel`` 0 RTT) and, with ``STATS_EN``,
``o_stats_host`` (link and word of the MIB window). ``STATS_CMD`` leaves as a
one-cycle ``o_stats_cmd_valid`` in the cycle after its write completes. Interrupt status bits are set
by the matching events of ``i_evt`` and by ``i_fatal``. REPORTs from
``bat_us_mac`` wait in an 8-deep FIFO and are written to LLID_REPORT in cycles
the host does not use. Every host write of ``LLID_CFG`` that completes
without PSLVERR is passed to the allocator on ``o_cfg_wr`` with the stored
fields, one cycle after the access starts its window.

The ``rx_reset_lead`` field of ``o_cfg`` carries ``LEAD``, the larger of the
stored ``RX_RESET_LEAD`` and ``WIN_TOL + 7``, formed from the two registers
without a further register stage, so a write of either reaches the gap and
the burst receiver with the same timing as before. A read of
``RX_RESET_LEAD`` returns the stored value.

A write of ``WIN_TOL`` or ``RX_RESET_LEAD`` is a raise when its field value
after the byte strobes is above the stored ``WIN_TOL``, or for
``RX_RESET_LEAD`` above ``LEAD`` (``o_cfg.rx_reset_lead``). A raise is
refused like the other setup errors when ``i_sched_busy`` from bat_grant is
high in its setup cycle, so ``o_pslverr`` stays a register. A raise that is
taken drives ``o_place_hold``, a register reset by ``i_rst_n``, high in the
two cycles after its setup cycle, whatever ``i_presetn`` does to the
access. The write sets ``o_cfg`` at the end of its completing cycle, the
first after setup, and bat_grant places a request taken in cycle ``c`` with
the configuration of ``c - 1``, so every request taken after the hold sees
the new value. ``STATUS.SCHED_BUSY`` is ``i_sched_busy`` in the read's setup
cycle.

``cfg_t`` gains ``laser_on_1g``, ``laser_off_1g``, ``sync_time_1g`` (16
bits each, stored after their clamps), ``disc_rate`` (2 bits) and
``fec_1g``. With ``US1G_EN = 0`` the unit ties ``disc_rate`` and ``fec_1g``
to zero and answers zero for them and for the 1G port counters. The two
LLID_STATE bits come with the state from ``bat_disc`` on ``o_disc_host``
(``sel`` 3), and the 1G port counters are read from ``bat_stats_port`` like
``FEC_SYMBOLS``.


bat_stats
---------

With ``STATS_EN = 1`` the top instantiates ``bat_stats`` in place of
``bat_stats_port``, which it contains. The units that see a per-link event
report it on a port of their own (``o_link_evt``, ``link_evt_t`` lanes), and
``bat_stats`` counts it in RAM by read-modify-write. It also answers the
``MIB`` window, takes ``STATS_CMD`` and drives ``SNAP`` and ``STATS_STATUS``
through ``bat_regs``.

Event ports
~~~~~~~~~~~

An event names its link, one counter ``cnt`` and the amount ``inc``. A frame
event (``DS_FRAMES``, ``US_FRAMES``) also carries the frame's bytes for the
octet counter, and ``marked`` counts a delivered frame in ``US_FEC_MARKED``
as well. Events of a discovery window or of a broadcast frame are not sent.
Each lane carries at most one event a cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - lane
     - counters
     - pulse
   * - ``bat_ds_mac`` 0, ingress
     - ``DS_UNREG_DROP`` to ``DS_RESET_DISCARD``
     - with the port event. An error inside a frame belongs to the link of
       its first beat, a reset discard to the link in TUSER of the first
       discarded beat.
   * - ``bat_ds_mac`` 1, sent
     - ``DS_FRAMES``, ``DS_OCTETS``
     - in the cycle in which the frame's /T/ or error block is on
       ``o_xgmii``. The /T/ follows the last beat through the lane rotation,
       so it leaves one to three cycles after that beat reaches the last
       transmit stage.
   * - ``bat_us_mac`` 0, coding
     - ``US_CODE_DROP``, 1 to 3 at once
     - with their amount on ``o_code_count``, one cycle after the frames end
       in the receive stage
   * - ``bat_us_mac`` 1, outcome
     - ``US_CRC8_DROP``, ``US_LLID_DROP``, ``US_FCS_DROP``,
       ``US_FEC_MARKED`` (MPCP frame with a decoder mark), ``US_OVERFLOW_DROP``,
       ``MPCP_REPORT``, ``MPCP_REG_REQ``, ``MPCP_REG_ACK``, ``MPCP_DROP``
     - with the port event
   * - ``bat_us_mac`` 2, delivered
     - ``US_FRAMES``, ``US_OCTETS``, ``US_FEC_MARKED``
     - with ``EV_US_FRAME``, for frames of both rates
   * - ``bat_us_mac`` 3, 1G outcome
     - ``US_CODE_DROP`` (1 to 7 at once), ``US_CRC8_DROP``,
       ``US_LLID_DROP``, ``US_FCS_DROP``, ``US_FEC_MARKED`` (MPCP frame with
       a decoder mark), ``US_OVERFLOW_DROP``, ``MPCP_REPORT``,
       ``MPCP_REG_REQ``, ``MPCP_REG_ACK``, ``MPCP_DROP``
     - 0 to 16 cycles after the port event on ``o_evt1g``, for frames
       of the 1G path (bat_us_mac, Second source)
   * - ``bat_us_sync`` 0, 1, 2
     - ``BURST_OK`` or ``BURST_DEREG``, ``BURST_MISSED``, ``BURST_CUT``
     - with the port event
   * - ``bat_grant``
     - ``GRANTS``
     - one cycle after a unicast window is appended to the expected-arrival
       list

Check, MPCP and overflow outcomes of one frame come two or three cycles
after it ends, and frames that reach the checks end at least four cycles
apart, so they share one lane. The cut burst is the newest burst, or the one
before it when the newest started in the cycle before the cut.

The two upstream paths meet here. Lanes 0 and 1 carry the 10G path only and
lane 3 the 1G path only, each with the outcome of each frame once, and the
client output takes whole frames of both paths in turn, so lane 2 carries
both. ``bat_us_mac`` spaces the 1G path's events on lane 3 at least 8
cycles apart and joins coding drops of one link that come closer into one
event. A 1G frame that reaches the checks takes at least 84 line bytes, 53
cycles of line time, so the merge needs only a small queue. The window and
burst events of both rates come from the one window check of
``bat_us_sync``, on its three lanes.

Rates and RAMs
~~~~~~~~~~~~~~

The counters of each source are one group, and a group has three RAMs
(``bat_ram_2p``, 256 deep). The slow RAM holds every counter whose lanes
are bounded well below one event a cycle. The lanes that can pulse every
cycle (fast lanes) get two RAMs, each holding part of every fast counter,
and a count is the sum of its two parts modulo its width. The fast lane
goes to fast RAM ``phase`` in the cycle after its pulse, ``phase``
alternating every cycle, so each fast RAM has every other cycle free for
the host. A single RAM reading once a cycle would leave the host no slot
while, for example, a client sends one-beat frames to an unregistered link.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - lane
     - at most
     - because
   * - ingress
     - 1 a cycle
     - one client beat a cycle, and a one-beat frame is a whole frame
   * - sent
     - 1 a cycle, ``k`` in ``n`` cycles with ``k <= floor(2n / 3) + 1``
       (3 in 4, 5 in 6)
     - terminating blocks are at least 2 blocks apart, and at least 3 after
       an error block, because the shortest errored frame is its /S/ block and
       an error block
   * - coding
     - 1 a cycle
     - drops of one cycle are one event, and a burst can hold any blocks
   * - outcome
     - 1 in 4 cycles
     - a frame that passes the coding checks spans 9 blocks or more
   * - delivered
     - 1 in 4 cycles
     - 60 client bytes are 4 beats, one taken a cycle
   * - 1G outcome
     - 1 in 8 cycles
     - spaced by ``bat_us_mac``
   * - each ``bat_us_sync`` lane
     - 1 in 6 cycles
     - one event of each kind a window, and windows start 5 TQ apart
   * - grant
     - 1 a cycle
     - one request is taken a cycle, up to the 512 list entries
   * - host
     - 1 in 7 cycles
     - a MIB read takes 4 cycles and the window engine 3 more, and a
       snapshot needs BUSY clear

.. list-table::
   :header-rows: 1
   :widths: 14 20 16 50

   * - group
     - RAM
     - size
     - word, from bit 0
   * - DS
     - slow
     - 256 x 80
     - ``DS_FRAMES``, then ``DS_OCTETS`` (48)
   * - DS
     - fast 0, fast 1
     - 256 x 160
     - ``DS_UNREG_DROP``, ``DS_OVERSIZE``, ``DS_CLIENT_ERR``,
       ``DS_UNDERRUN``, ``DS_RESET_DISCARD``
   * - US
     - slow
     - 256 x 400
     - ``US_FRAMES``, ``US_CRC8_DROP``, ``US_LLID_DROP``, ``US_FCS_DROP``,
       ``US_FEC_MARKED``, ``US_OVERFLOW_DROP``, ``MPCP_REPORT``,
       ``MPCP_REG_REQ``, ``MPCP_REG_ACK``, ``MPCP_DROP``, then ``US_OCTETS``
       (48), then the 1G part of ``US_CODE_DROP``
   * - US
     - fast 0, fast 1
     - 256 x 32
     - ``US_CODE_DROP``
   * - CTL
     - slow
     - 256 x 128
     - ``BURST_OK``, ``BURST_MISSED``, ``BURST_CUT``, ``BURST_DEREG``
   * - CTL
     - fast 0, fast 1
     - 256 x 32
     - ``GRANTS``

That is 1,056 bits a link and 264 Kbit in all. Each event touches one word
of one RAM. ``US_CODE_DROP`` has three parts, the two fast ones of the 10G
coding lane and a slow one of the 1G lane, and a read or snapshot sums all
three modulo 2^32.

Queues
~~~~~~

Fast lanes never wait and have no queue. Each slow lane has a 4-entry queue
(``bat_fifo``), and the slow RAM takes one entry a cycle in turn from its
lanes, in every cycle in which it has no host operation. Host operations
take at most 2 of every 8 cycles of a slow RAM (a read and a snapshot), so
the queues get at least 3 of 4 cycles.

The sent lane is the only slow lane of the DS group and the heaviest one.
Client frames of an /S/ block and an error block, each with a 12-byte gap,
end every 3 blocks, so their events come 2 in 3 cycles, and a /T/ in lanes 0
to 3 lets the first of them end 2 blocks after it. The worst run is a /T/
in slot 0 followed by such frames, with events in cycles 0, 1, 2, 4, 5, 7,
8 and so on. We bound the queue over a busy period of ``n`` cycles that
starts with the queue empty. It takes at most ``floor(2n / 3) + 1`` events
and pops in every cycle after the first except those of the ``h`` host
operations, so an event offered at its end finds at most
``floor(2n / 3) + 2 - n + h`` entries. With ``h <= 2`` for ``n <= 8``, and 2
more for every further 8 cycles, this is at most 3 (``n <= 3`` with both
host operations), so the queue never overflows. An exhaustive search over
these event and host patterns gives at most 2 entries and a wait of at most
3 cycles. The long-run load is below 2 in 3 because of the FEC holds, and
the host takes at most 1 in 4, so the queue drains.

The other groups carry at most 5/8 of a cycle a cycle (outcome and
delivered at 1 in 4 each and 1G outcome at 1 in 8, three ``bat_us_sync``
lanes at 1 in 6 each). Their worst
backlog is all lanes of a group pulsing in one cycle with two host
operations waiting, which leaves at most two entries in a queue and a wait
of at most 6 cycles. An assertion in ``bat_stats_group`` and the queue's own
check stop the simulation on an event offered to a full queue, and
``bat_ds_mac`` checks the block spacing of its frame events.

Pipeline and forwarding
~~~~~~~~~~~~~~~~~~~~~~~

Each RAM takes at most one operation a cycle: an event, a host read or a
snapshot, which zeroes the word it reads. An operation reads in stage 0,
takes the RAM word or a forwarded one in stage 1, adds in stage 2 and writes
in stage 3. The operations one, two and three ahead of it on the same word
are covered: stage 1 takes the word being written (two ahead) or the one
written in the cycle before (three ahead), and stage 2 takes the sum of the
operation just ahead. A read of the address being written is left out,
because forwarding covers it and the RAM does not allow it. The RAM read,
the forwarding choice and the add are in separate cycles. An assertion
compares every stage-2 word with a model of the latest write of its link.

Host read
~~~~~~~~~

A MIB read goes to the three RAMs of its counter's group and takes
precedence over snapshots and slow queues. The slow RAM and the free fast
RAM read in the cycle of the request, the other fast RAM one cycle later.
Each RAM answers from stage 1 with the word that stage takes (the RAM word or
a forwarded write), zero for a cleared link, and leaves out the operation in
stage 2. The answer comes 4 cycles after the request, as the common rules
require. Words 26 to 31 answer zero in the next cycle. A new request is taken
in the cycle after an answer, which happens when the window engine passes on
a request that waited for an abandoned one.

A read includes every event pulsed 9 or more cycles before its setup cycle
and none pulsed after the second cycle before it. A fast event is in the read
exactly when it was pulsed 2 or more cycles before the setup cycle. A slow
event waits up to 6 cycles in its queue and writes 3 cycles after it leaves
the queue.

With the orphan rule of ``bat_regs`` the slowest case is an ``i_presetn``
that cuts a MIB read of a fast counter in its first access cycle, followed at
once by another such read. The abandoned request, issued in cycle ``r``, is
answered in ``r + 4``, the new request goes out in ``r + 5`` and is answered
in ``r + 9``, and PREADY rises in ``r + 10``. The new access started its
setup in ``r + 1``, so it has exactly 8 wait states.

Snapshot and clear
~~~~~~~~~~~~~~~~~~

A SNAPSHOT command zeroes ``SNAP`` and issues a snapshot operation on all
nine RAMs, each in the first cycle it has free. The words they read are
summed into ``SNAP`` as they come back, and BUSY falls within 12 cycles.
Each event is one operation on one RAM, so it lands either before that
RAM's snapshot (in ``SNAP``) or after it (in the counter).

CLEAR_ALL marks link ``n`` cleared in every RAM in the ``(n + 1)``-th cycle
after the command reaches the unit, and BUSY stays set for those 256 cycles.
Each RAM keeps one cleared flag a link in flops. An operation on a flagged
link takes zero in place of the word it read and clears the flag when it
writes, and a clear in the cycle of that write comes after it. An event
operation added in that cycle or before is wiped, and one added later is
counted. A fast event pulsed in the cycle before the clear of its link or
later lands after the clear, and so does a slow one, whose queue can only
delay it. A snapshot or host read of a flagged link reads zero.

Reset
~~~~~

``i_rst_n`` resets the queues, the pipelines, the cleared flags, ``SNAP``,
BUSY and the last snapshot link. During the sweep every RAM writes zero at
``sweep_addr``, no operation is issued and events are not counted. A
snapshot written during the sweep waits for its end.

bat_stats_port
--------------

One 32-bit counter for each event of ``evt_vec_t``, plus the corrected-symbol
counter and the five 1G counters. The 1G path reports its counts each cycle
as amounts: 0 to 2 invalid code-groups (``o_code_err`` of ``bat_us1g_pcs``),
and a corrected codeword with 1 to 8 symbols, an uncorrectable codeword and
a frame buffer drop (``o_evt`` and ``o_sym1g`` of ``bat_us1g_fec``), each
counter adding its amount in one cycle. The eight upstream frame counters
(``US_CRC8_DROP`` to ``US_MPCP_DROP``) also add the bits of ``bat_us_mac``'s
``o_evt1g``. Seven of them add their bit of ``i_evt`` as well, so each can
add 2 in a cycle. ``US_CODE_DROP`` instead adds ``i_code_count`` (0 to 3,
from ``o_code_count`` of ``bat_us_mac``) and its 1G bit, so it can add 4,
and its bit of ``i_evt`` is not read. ``i_clear`` zeroes them
all. An event in the clear cycle lands after the clear, so that counter then
reads that cycle's amount.

The 1G amounts arrive on ``i_code_err`` (2 bits), ``i_fec1g_evt`` (3 bits,
in the bit order of ``o_evt`` of ``bat_us1g_fec``), ``i_sym1g`` (4 bits) and
``i_evt1g`` (``evt1g_vec_t``), and the five 1G counters leave on
``o_counts_1g`` in register order (``US1G_CODE_ERR`` first) for
``bat_regs`` (``i_counts_1g``). The unit has a parameter ``US1G_EN``, and
with ``US1G_EN = 0`` these inputs are not read and the 1G counters hold
zero. ``bat_stats`` has the same parameter, and with ``US1G_EN = 0`` link
lane 3 is not read.
