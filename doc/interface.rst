Batna-OLT interface specification
=================================

Batna-OLT is the MAC subsystem of a 10.3125 Gb/s symmetric PON line terminal.
It runs in one clock domain at 78.125 MHz, and each cycle carries two 66-bit
blocks in each direction. This note specifies everything seen at the ports and
registers. The formats that the project defines itself (preambles, MPCP frames,
the codeword mapping, the burst framing) are given here once, and every number
that verification needs is in `Numbers`_.

Ports
-----

Every port is sampled on the rising edge of ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``i_clk``
     - in
     - 1
     - 78.125 MHz clock, the line rate over 132 bits
   * - ``i_rst_n``
     - in
     - 1
     - datapath reset, synchronous, active low
   * - ``i_presetn``
     - in
     - 1
     - APB reset, synchronous, active low
   * - ``i_ds_tdata``
     - in
     - 128
     - downstream client data, byte 0 in [7:0] and first on the line
   * - ``i_ds_tkeep``
     - in
     - 16
     - byte enables, all ones except on a last beat, contiguous from byte 0
   * - ``i_ds_tlast``
     - in
     - 1
     - last beat of a frame
   * - ``i_ds_tuser``
     - in
     - 10
     - [7:0] link index, [8] broadcast, [9] error (read on the last beat)
   * - ``i_ds_tvalid`` / ``o_ds_tready``
     - in / out
     - 1
     - AXI4-Stream handshake
   * - ``o_us_tdata``
     - out
     - 128
     - upstream client data, byte 0 in [7:0]
   * - ``o_us_tkeep``
     - out
     - 16
     - byte enables, as downstream
   * - ``o_us_tlast``
     - out
     - 1
     - last beat of a frame
   * - ``o_us_tuser``
     - out
     - 10
     - [7:0] link index, [8] zero, [9] error (valid on every beat, set only
       on the last beat)
   * - ``o_us_tvalid`` / ``i_us_tready``
     - out / in
     - 1
     - AXI4-Stream handshake
   * - ``o_pma_tx_data``
     - out
     - 132
     - two transmit blocks, block 0 in [65:0], bit 0 leaves first
   * - ``o_pma_tx_laser_en``
     - out
     - 1
     - downstream laser enable
   * - ``i_pma_rx_data``
     - in
     - 132
     - 132 received line bits, bit 0 arrived first, no alignment
   * - ``i_pma_rx_sd``
     - in
     - 1
     - signal detect from the burst-mode receiver, asynchronous
   * - ``o_pma_rx_reset``
     - out
     - 1
     - burst-mode receiver reset pulse
   * - ``i_pma_rx1g_data``
     - in
     - 16
     - 16 received unit intervals (UI) of the 1.25 Gb/s receiver output,
       bit 0 arrived first, no alignment (1.25 Gb/s upstream)
   * - ``o_pma_rx_rate``
     - out
     - 1
     - receiver rate select, 0 for 10.3125 Gb/s and 1 for 1.25 Gb/s
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - byte address, bits [1:0] ignored
   * - ``i_pwdata`` / ``o_prdata``
     - in / out
     - 32
     - APB4 data
   * - ``i_pstrb``
     - in
     - 4
     - byte strobes, honoured on flop registers, a RAM window writes whole
       words
   * - ``i_pprot``
     - in
     - 3
     - ignored
   * - ``o_pready`` / ``o_pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``o_irq``
     - out
     - 1
     - level interrupt, the OR of enabled status bits

Client streams
~~~~~~~~~~~~~~

A downstream frame runs from DA to the end of the payload, without FCS. The
link index in TUSER selects the LLID. With the broadcast bit set the frame goes
out with the broadcast LLID whatever the index. TUSER is read on the first beat
(link index, broadcast) and on the last beat (error). The MAC pads short frames
to 60 bytes with zero bytes and appends the FCS.

A frame is dropped whole, and counted, when at its first beat the link index is
not REGISTERED and the broadcast bit is clear. A frame is ended early with an
error block, and counted, when it passes 2,000 bytes with FCS (the rest of it is
consumed and discarded), when TUSER error is set on its last beat, or when
TVALID falls inside it (underrun; the rest of it is consumed and discarded).
The client must keep TVALID high through a frame once its first beat is
accepted, because the line cannot wait. The error block takes the whole block
in which the first beat not sent would start, so it follows the last block
sent and can take the place of up to four bytes before that beat. With TUSER
error the last beat is not sent, so a one-beat frame that starts at byte 4
carries /S/ 55 D5 55 before its error block.

The payload signals of a stream (data, keep, last, user) are undefined
while its valid is low, after reset included.

An upstream frame is delivered from DA to the end of the payload, FCS removed,
with the link index of the LLID that sent it. TUSER error is set on the last
beat of a frame whose FCS passed but which touched a codeword the FEC decoder
could not correct. Upstream frames are stored whole before they leave. When the
output buffer cannot take a whole frame because the client holds TREADY low,
that frame is dropped and counted. A frame is never truncated.

Resets
~~~~~~

Both resets are sampled on the rising edge of ``i_clk``, and one edge that
samples a reset low is enough. At power-up both must be asserted together, so
that every output is known when they end.

``i_rst_n`` resets the datapath, the control plane and the configuration. After
it is released the RAM-held tables are cleared by a 256-cycle sweep. Until the
sweep ends ``o_ds_tready`` is low, ``o_us_tvalid`` is low, the transmitter
sends idle blocks with ``o_pma_tx_laser_en`` low, and APB accesses to RAM
windows complete with PSLVERR. After the sweep, ``i_ds_tvalid`` beats are
discarded and counted (``DS_RESET_DISCARD``, once per frame) up to and including
the first beat with TLAST, because a client that was not reset may be in the
middle of a frame. A client that sees ``i_rst_n`` asserted must discard any
upstream frame it has received without TLAST. Discovery stays closed for
``O`` plus 6,400 TQ after the sweep, with ``O`` (Registers, ``ONU_TIMEOUT``)
taken from ``ONU_TIMEOUT`` as it stands during the hold, and no LLID is
handed out in that time, because ONUs keep their LLIDs through the OLT's
reset until their own timeout. A write that lowers ``O`` below the time
already held ends the hold at once. Once open, discovery is not held again
until the next ``i_rst_n``.

``ONU_TIMEOUT`` is reset with the rest of the configuration, so the hold
runs on the reset value unless the host writes it during the hold. A host
whose ONUs time out later than the reset value must therefore write
``ONU_TIMEOUT`` while ``STATUS.DISC_HOLD`` reads 1, which at the reset value
is within 3,131,400 TQ of the sweep.

``i_presetn`` resets only the APB slave's protocol state: an access in progress
is abandoned, and ``o_pready`` and ``o_pslverr`` return to their idle values.
Configuration, status, the host grant FIFO and every datapath unit are left
alone, and traffic continues unbroken. A flop register write cut short by
``i_presetn`` has no effect. An access may start in the first cycle
after either reset ends. During the sweep it completes with PSLVERR on a RAM
window and normally elsewhere.

Line format
-----------

Blocks
~~~~~~

The line carries 64B/66B blocks as in 10GBASE-R. Bit 0 of a 66-bit block
leaves first. Bits [1:0] are the sync header, 2'b10 for a data block (0 then
1 on the line) and 2'b01 for a control block. Bits [65:2] are the payload, byte
0 of the block in [9:2]. Control blocks use the 10GBASE-R block types for
start at byte 0 (0x78) and byte 4 (0x33), terminate at bytes 0 to 7 (0x87,
0x99, 0xAA, 0xB4, 0xCC, 0xD2, 0xE1, 0xFF) and all-control (0x1E, with idle
0x00 or error 0x1E in each 7-bit field).

Payload bits are scrambled by the self-synchronizing scrambler
x^58 + x^39 + 1 of 10GBASE-R, payload bit 2 of a block first. The state holds
the last 58 scrambled bits with the newest in state bit 0, and each output bit
is the input bit XOR state bits 38 and 57. Sync headers and parity blocks are never
scrambled, and the scrambler state does not advance over them. The downstream
scrambler starts from all ones at the first block of the first codeword after
the sweep. Upstream, both the ONU's scrambler and the OLT's descrambler are
loaded with ``US_SEED`` as that state at the first payload bit after the burst
delimiter.

The downstream transmitter deletes all-idle blocks to make room for parity
(see `Downstream codeword stream`_). Deletion happens before the scrambler, so
the receiver's descrambler sees an unbroken scrambled stream.

LLID preamble
~~~~~~~~~~~~~

Every frame starts with an 8-byte preamble in place of the Ethernet preamble.
Its first byte position carries /S/, and the seven bytes that follow are:

.. list-table::
   :header-rows: 1

   * - byte
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - value
     - 0x55
     - 0xD5
     - 0x55
     - 0x55
     - LLID[15:8]
     - LLID[7:0]
     - CRC-8

The LLID of link index ``n`` is ``n`` (0x0000 to 0x00FF). The broadcast LLID is
0x7FFF. The CRC-8 uses x^8 + x^2 + x + 1 with initial value zero and no final
inversion, over bytes 2 to 6 (0xD5, 0x55, 0x55 and the LLID), each byte taken
least significant bit first::

    crc = 0
    for byte in bytes[2..6]:
        for i in 0..7:
            fb  = bit7(crc) xor bit_i(byte)
            crc = ((crc << 1) and 0xFF) xor (0x07 if fb else 0)

Over 0xD5 0x55 0x55 0x00 0x00 it gives 0xE0, and over 0xD5 0x55 0x55 0x7F 0xFF
it gives 0xD1.

The FCS is the Ethernet CRC-32 over DA to the end of the pad, sent least
significant byte first (``zlib.crc32`` of those bytes, little endian).

MPCP frames
~~~~~~~~~~~

MPCP frames are 64 bytes with FCS: DA, SA, EtherType 0x8808, a 2-byte opcode,
a 4-byte timestamp, the fields below, zero pad to 60 bytes and the FCS. Every
multi-byte field is big endian. Downstream frames carry DA
01-80-C2-00-00-01 (GATE) or the ONU's MAC address (REGISTER), and SA
``OLT_MAC``. Upstream frames carry DA 01-80-C2-00-00-01 and SA the ONU's MAC
address. Offsets count from the first byte of DA.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - frame
     - opcode
     - fields from offset 20
   * - GATE
     - 0x0002
     - flags (1): [2:0] grant count 1 to 4, [3] discovery, [4] 1G (a
       discovery window for ONUs that send at 1.25 Gb/s, zero in a unicast
       GATE), [7:5] zero; then per grant start time (4, ONU time in TQ) and
       length (2, TQ); a discovery GATE has one grant and then sync time (2,
       TQ)
   * - REPORT
     - 0x0003
     - queue sets (1) = 1, bitmap (1) = 0x01, queued bytes (4)
   * - REGISTER_REQ
     - 0x0004
     - flags (1): 0x01 register, 0x03 deregister; pending grants (1)
   * - REGISTER
     - 0x0005
     - assigned port (2, the LLID); flags (1): 0x01 register,
       0x02 deregister, 0x04 deny; sync time (2); echoed pending grants (1);
       laser on time (2); laser off time (2); upstream FEC (1): 0x01 send
       with FEC at 1.25 Gb/s, 0x00 otherwise
   * - REGISTER_ACK
     - 0x0006
     - flags (1): 0x01 acknowledge, 0x00 refuse; echoed assigned port (2);
       echoed sync time (2)

A GATE carries the LLID of its grants in the preamble, or the broadcast LLID
when it is a discovery GATE. A REGISTER always carries the broadcast LLID in the
preamble and the ONU's MAC address as DA, whatever its flags. Upstream, an
ONU sends REGISTER_REQ in a discovery window with the broadcast LLID in its
preamble, and every other frame with its own LLID. A REPORT's queued bytes count
each frame still waiting after the burst that carries the REPORT, each as its
length with FCS plus 20 (8 bytes of preamble and 12 of gap).

An ONU sends upstream either at 10.3125 Gb/s (a 10G ONU) or at 1.25 Gb/s (a
1G ONU), and it answers only discovery GATEs of its own rate, told by flag
bit 4. A discovery GATE carries the sync time of its rate, ``SYNC_TIME`` or
``SYNC_TIME_1G``. A REGISTER to a 1G ONU carries ``SYNC_TIME_1G``,
``LASER_ON_1G`` and ``LASER_OFF_1G`` in the fields where a REGISTER to a 10G
ONU carries ``SYNC_TIME``, ``LASER_ON`` and ``LASER_OFF``. A deny REGISTER
takes the rate of the discovery window that its REGISTER_REQ came in, and
every other REGISTER the rate of its LLID (`Upstream rates`_). The upstream
FEC byte is 0x01 only in a REGISTER with the register flag to an LLID
registered with FEC, so every REGISTER to a 10G ONU, and every discovery
GATE for 10G ONUs, is the same frame as in release 1.0. The register values
in a REGISTER or discovery GATE (the burst overheads, the sync time and
``OLT_MAC``) are sampled when the MAC loads the frame's descriptor as its
next MPCP frame. That is the first cycle in which the descriptor is presented
while no other MPCP frame waits and none was sent in the two cycles before,
so a write that completes in cycle ``w`` reaches the frames loaded from
``w + 1``. A frame waits up to and including the cycle in which it is taken,
and the two cycles after a frame is taken for sending (a cancelled GATE is
not sent) are left for the start of its read. A REGISTER presented while a
GATE waits takes its place, and the GATE is loaded again, with the values of
that cycle, in the third cycle after the REGISTER is taken. A loaded frame can wait about 120
cycles for a 2,000-byte client frame to end.

The burst overheads reach an ONU only in the REGISTER that it gets, and
placement uses the values in effect when each request is taken (Grant
arithmetic). The host therefore changes the overheads of a rate only while
no ONU of that rate is registered or registering, because a window placed
with other values than the ONU's misses its burst. It changes ``OLT_MAC``
only while no MPCP frame is sent, because its two halves are written in
separate accesses and a frame loaded between them carries one half of each.
The late check of a GATE uses ``GATE_LEAD`` as it stood three cycles before
the GATE is taken, so a write that completes in ``w`` applies to GATEs taken
from ``w + 3``. An MPCP frame is taken for sending 14 cycles before its /S/ block
is at ``o_pma_tx_data``. A unicast GATE whose LLID is neither REGISTERING nor
REGISTERED in the cycle before it is taken, 15 cycles before its /S/ block
would be at ``o_pma_tx_data``, is not sent and counts in
``DS_GATE_CANCEL``.

A 1G ONU counts each waiting frame in its REPORT as the line bytes that the
frame takes at 1.25 Gb/s, with its preamble and gap, and with its parity and
FEC delimiters when it sends with FEC (the 1.25 Gb/s upstream section).
Every /S/ starts an ordered set, so each frame takes an even number of line
bytes, two to a TQ. A 64-byte MPCP frame takes ``R1`` = 84 line bytes without
FEC and 102 with it.

Timestamps
~~~~~~~~~~

``localTime`` is a 32-bit count of TQ (16 ns) plus a fraction in fifths of a
TQ. It advances exactly 4 fifths a cycle, so 4 TQ every 5 cycles, and it starts
at zero: ``localTime`` is zero in the cycle that ends with the first clock
edge at which ``i_rst_n`` is sampled high. A block leaving in slot 0 of a cycle starts at that
cycle's ``localTime``, and slot 1 starts 2 fifths later. Bit ``i`` of a PMA
word (either direction) is on the line ``i`` line bits after the cycle's
``localTime``, with 33 line bits to a fifth and 165 to a TQ.

The timestamp of a GATE or REGISTER is the ``localTime`` of its /S/ block at
the MAC's output, rounded to the nearest TQ: fifths 0 to 2 round down and 3 and
4 round up. MPCP frames always start at byte 0 of a slot-0 block. The /S/ block
reaches ``o_pma_tx_data`` exactly Lds = 10 cycles (8 TQ) later, in slot 0.

An ONU sets its clock to the timestamp when the first bit of that /S/ block
reaches it. Its timestamps are its ``localTime`` at the first bit of its
burst's delimiter, a whole TQ.

The OLT measures RTT from every REGISTER_REQ and REPORT as the arrival time of
the first bit of the burst delimiter at ``i_pma_rx_data``, less the frame's
timestamp, rounded to the nearest TQ (82 line bits and fewer past a TQ round
down). RTT therefore includes Lds. The fiber round trip that ranging reports is
RTT less 8 TQ.

Grant arithmetic
~~~~~~~~~~~~~~~~

A grant is a start time in ONU time and a length in TQ. An ONU starts its laser
at the start time. Its burst is laser-on time, the sync pattern, the burst
delimiter, the codewords and the end delimiter, and its laser goes off after
the end delimiter. The sync pattern is sent as 66-bit blocks ``SYNC_PATTERN``
that end exactly where the delimiter starts, the first one cut at its start
when ``SYNC_TIME`` is odd. What the ONU sends during laser-on time is not
defined, and the OLT does not rely on it. The delimiter
starts at ONU time start + ``LASER_ON`` + ``SYNC_TIME``.

A burst that carries ``D`` data blocks occupies ``D + 4C + 2`` blocks after
the sync pattern, with ``C = ceil(D / 27)`` codewords, and needs a grant of
``LASER_ON + SYNC_TIME + ceil(2 (D + 4C + 2) / 5)`` TQ. An ONU with ``B``
queued bytes (REPORT units) needs ``D = ceil((B + 84) / 8)`` data blocks,
which include its REPORT.

The OLT places a unicast grant at an arrival time ``A`` and sends start
``A - RTT``. The window's expected delimiter arrival is
``A + LASER_ON + SYNC_TIME`` and the window ends at ``A + length``. A
discovery grant is sent with start ``A`` and its window ends at
``A + length + 12512`` because the ONU's RTT is not known yet. The 12,512 TQ
cover the longest fiber round trip (12,500 TQ), Lds and rounding.

Placement uses the LLID's latest RTT. Counted from the cycle whose
``i_pma_rx_data`` holds the last bit of a REPORT's /T/ block, requests taken
for placement from the 77th cycle on use that REPORT's RTT, and requests
taken up to the 72nd cycle use the previous one, while no other MPCP message
waits ahead of the REPORT. Every grant of a GATE group uses the RTT of the
group's first request.

Every window, unicast or discovery, is followed by the gap

    ``G = max(LASER_OFF + GUARD, 2 WIN_TOL, WIN_TOL + 4 - LASER_ON - SYNC_TIME, LEAD + WIN_TOL + 7)`` TQ,

where ``LEAD = max(RX_RESET_LEAD, WIN_TOL + 7)`` is the receiver reset lead
in use (Registers), with the third term counted as zero when ``LASER_ON + SYNC_TIME`` is at least
``WIN_TOL + 4``, and the next window starts no earlier than the end plus
``G``. Each term keeps one rule at every register setting:

- ``LASER_OFF + GUARD`` gives the ONU's laser time to go off.
- ``2 WIN_TOL`` keeps a burst that lands ``WIN_TOL`` late clear of the next
  one landing ``WIN_TOL`` early, so upstream arrivals never overlap. The
  first one's end delimiter ends no later than the next one's laser-on time
  starts.
- ``WIN_TOL + 4 - LASER_ON - SYNC_TIME`` makes up any shortfall of burst
  overhead below ``WIN_TOL + 4`` TQ, the least that the upstream decoder
  needs to decode every codeword of neighbouring bursts
  (`Upstream burst reception`_).
- ``LEAD + WIN_TOL + 7`` makes the receiver reset pulse of the next
  window come due only after the previous burst's hold is over. That burst
  ends at the latest in the first cycle past its window end plus
  ``WIN_TOL`` (its limit), a cycle that starts at most 4/5 TQ after the
  limit, and holds the reset off for 7 cycles (28/5 TQ) more. Its last held
  cycle therefore starts at most 32/5 TQ after the limit, so a pulse that
  comes due 7 TQ or more after the limit rises after the hold.

The last term always exceeds the third. The third is kept so that the
decoder's spacing does not rest on the receiver reset rule. With the reset
values ``G`` is ``LASER_OFF + GUARD`` (36 TQ).

A write of ``LASER_ON``, ``SYNC_TIME``, ``LASER_OFF``, ``GUARD``,
``WIN_TOL`` or ``RX_RESET_LEAD`` applies to the placement of requests taken
from the second cycle after the write completes, and never moves a window
already placed. A list entry holds the window's times but not the tolerance
or the lead, so the burst receiver takes ``WIN_TOL`` and ``LEAD`` for a
window when it takes the window from the list, and until then times the
window's receiver reset pulse by the ``LEAD`` in use. The guarantees above
therefore need neither value to rise while a window placed with the old
values can still be received. The register file enforces this:

- A write that would raise ``WIN_TOL``, and a write of ``RX_RESET_LEAD``
  whose value after its byte strobes is above ``LEAD``, are raises. A raise
  whose setup cycle finds the schedule busy completes with PSLVERR and has
  no effect.
- Every other write of the two registers is taken, busy or not.
- When a raise is taken, no request is taken for placement in the two
  cycles after its setup cycle, so every request taken later is placed with
  the new values.

The schedule is busy in a cycle when any of these holds:

- a request for placement is offered, which is a discovery or REGISTER_ACK
  request, one of the allocator's, or a host grant request in the FIFO,
- a request taken in an earlier cycle has not reached the list yet, or its
  window is in the list,
- the burst receiver holds a window that it took from the list. It holds it
  up to and including the 4th cycle after the first cycle whose
  ``localTime`` is past the window end plus the ``WIN_TOL`` it took.

Every window counts, unicast or discovery, cancelled or not, whatever its
LLID and that LLID's state. ``STATUS.SCHED_BUSY`` shows the state of the
read's setup cycle. The reasons are these:

- An offered request can be taken in the setup cycle of the write, before
  the write has effect, and would be placed with the old gap.
- A window that the burst receiver holds has only its old gap behind it,
  and the next window placed can start right after that gap. With the
  reset values and ``WIN_TOL`` raised from 2 to 40, a window placed 36 TQ
  after the end of one still open could arrive 4 TQ before that one's end,
  6 TQ before its limit, and its pulse would come due 11 TQ before that
  one's end.
- A cancelled window keeps its zone and its receiver reset pulse, and the
  next window follows it by the old gap. For example a cancelled 10 TQ host
  window and the next one, whose expected delimiters are 46 TQ apart with
  the reset values, would have zones that overlap once ``WIN_TOL`` is
  raised to 40.
- A lower value only narrows the zones and delays the pulses, and every gap
  already placed was formed with the larger value, so lower and equal
  values are always taken. An ``RX_RESET_LEAD`` value up to ``LEAD`` leaves
  ``LEAD`` unchanged and is taken too.

Requests that meet a write of either register have these outcomes:

- A request first offered in the setup cycle of a raise makes it refused. A
  request first offered in the cycle after is taken no earlier than the 3rd
  cycle after the setup cycle, and is placed with the new values.
- A window appended to the list in the setup cycle was taken 3 cycles
  before, so the raise is refused.
- A raise whose setup cycle is the last cycle in which the burst receiver
  holds a window is refused, and one set up in the next cycle is taken when
  nothing else keeps the schedule busy.
- An HGRANT write that completes in the cycle before the setup cycle has put
  a request in the FIFO, so the raise is refused. The two accesses cannot
  meet in one cycle.
- A raise cut short by ``i_presetn`` has no effect, and placement still
  pauses for the two cycles.
- A lower value written while windows are listed or held applies to each of
  them or not, as the burst receiver's timing gives (unit notes,
  bat_us_sync), and the specification leaves that free. Each window is
  checked with one ``WIN_TOL``, and its pulse rises by the old or the new
  ``LEAD``. Every guarantee holds either way.

To raise either value in service, the host stops the sources of windows (it
clears ``DISC_EN`` and the admin enable of the allocator's LLIDs and writes
no HGRANT), waits for ``STATUS.SCHED_BUSY`` to read zero and then writes.
A refused write can simply be repeated.

Every window has the upstream rate of its ONU: a unicast window that of its
LLID when the request is placed, a discovery window the rate it was opened
for (`Upstream rates`_). A burst of a 1G ONU is laser-on time,
``SYNC_TIME_1G`` of idle ordered sets and its frames, and its laser goes off
after the gap of its last frame, which ends within the grant. Its first /S/
leaves at ONU time start + ``LASER_ON_1G`` + ``SYNC_TIME_1G``. A TQ is 20 UI
at 1.25 Gb/s, two code-groups, so frames of ``n`` line bytes need a grant of
``LASER_ON_1G + SYNC_TIME_1G + ceil(n / 2)`` TQ. A 1G window placed at
``A`` expects its first /S/ at ``A + LASER_ON_1G + SYNC_TIME_1G``, and it ends
as a 10G window does, at ``A + length``, or ``A + length + 12512`` for
discovery.

Each window is followed by the gap of its own rate. ``G`` above follows a
10G window, and a 1G window is followed by

    ``G1 = max(LASER_OFF_1G + GUARD, 2 WIN_TOL, LEAD + WIN_TOL + 7)`` TQ.

The next window may have either rate, so each term keeps its rule in both
orders, 10G then 1G and 1G then 10G:

- ``LASER_OFF_1G + GUARD`` gives the 1G ONU's laser time to go off. The
  laser-on time of the next burst lies inside its own window, so only the
  earlier window's laser-off time enters the gap.
- ``2 WIN_TOL`` keeps the arrivals apart. A 10G burst's end delimiter ends
  by its limit (window end plus ``WIN_TOL``), and so does the last
  code-group of a 1G burst, because its ONU sends nothing past its grant.
  The next burst of either rate, laser-on time included, arrives no earlier
  than its window start less ``WIN_TOL``.
- ``LEAD + WIN_TOL + 7`` makes the next window's receiver reset pulse come
  due after the burst's hold, as it does after a 10G window. The receiver's
  rate changes only when a pulse rises (the 1.25 Gb/s upstream section), so
  it never changes under a burst, and the pulse ends before the earliest
  arrival of the next window at either rate. This term needs the 1G burst
  receiver to keep the bound of a 10G burst: whatever ends a 1G burst
  (lost lock, signal detect or its limit), its hold is over by the 7th
  cycle after the first cycle whose ``localTime`` is past its limit.
- The decoder's term is left out. The 1G path does not use the
  RS(255,223) decoder, and a 10G burst placed after a 1G window is further
  from the previous 10G burst than the gap ``G`` alone would put it, so the
  decoder's spacing holds across a 1G window.

With the reset values ``G1`` is ``LASER_OFF_1G + GUARD`` (36 TQ), the same
as ``G``. A write of ``LASER_ON_1G``, ``SYNC_TIME_1G`` or ``LASER_OFF_1G``
applies to placement as a write of the 10G overheads does, to requests taken
from the second cycle after the write completes, and never moves a window
already placed.

The REGISTER_ACK grant covers the burst overhead of the ONU's rate, the
REGISTER_ACK and one REPORT:

- 10G ONU: ``max(ACK_LEN, LASER_ON + SYNC_TIME + 11)`` TQ. The two frames
  are 168 bytes, 21 data blocks in one codeword, which with the parity and
  the two delimiters are 27 blocks or 11 TQ (``T(84)`` of `Allocation`_).
  The sum is taken as 65,535 when it is larger.
- 1G ONU: ``max(ACK_LEN, LASER_ON_1G + SYNC_TIME_1G + R1)`` TQ. The two
  frames are ``2 R1`` line bytes, so they take ``R1`` TQ, 84 without FEC
  and 102 with it, as the LLID was registered. The register ceilings keep
  the sum at most 32,868 TQ.

``ACK_LEN`` is the least REGISTER_ACK grant. With the reset values the grant
is 100 TQ at 10G, as in release 1.0, and 170 TQ at 1G (188 TQ with FEC).
The length is formed from the registers when the grant is requested, which is
after the REGISTER has left.

The discovery grant likewise covers the burst overhead of its rate and one
REGISTER_REQ:

- 10G window: ``max(DISC_LEN, T(0))`` TQ, with ``T(0) = LASER_ON +
  SYNC_TIME + 7`` of `Allocation`_, taken as 65,535 when it is larger.
- 1G window: ``max(DISC_LEN, LASER_ON_1G + SYNC_TIME_1G + 51)`` TQ. An ONU
  may send its REGISTER_REQ with FEC, so the frame is counted at 102 line
  bytes. The register ceilings keep the sum at most 32,817 TQ.

``DISC_LEN`` is the least discovery grant. With the reset values both
grants are 200 TQ, so every 10G discovery GATE is the one of release 1.0. The
length is formed from the registers when the window is requested, and the
window ends at ``A`` plus that length plus 12,512 TQ.

Upstream rates
~~~~~~~~~~~~~~

An LLID's rate is fixed when a REGISTER_REQ takes it from the free list. An
ONU that answered a 1G discovery window is a 1G ONU, and its LLID is also
registered with FEC when ``CTRL.FEC_1G`` is set at that moment. The LLID
keeps both until it returns to FREE, and ``LLID_STATE`` shows them. Its
windows, GATEs, REGISTERs and grant sizes all follow them. A host grant
takes the rate of its LLID when it is placed, and the host must size it by
the 1G arithmetic for a 1G LLID.

``CTRL.DISC_RATE`` sets the rate of the discovery windows:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - value
     - discovery windows
   * - 0
     - for 10G ONUs only (reset value, as in release 1.0)
   * - 1
     - for 1G ONUs only
   * - 2
     - both in turn: a window is for 1G ONUs when the previous discovery
       window was for 10G ONUs, and for 10G ONUs otherwise, the first after
       ``i_rst_n`` included

Discovery still opens one window every ``DISC_PERIOD``, so in turn each rate
gets a window every ``2 DISC_PERIOD``. The rate is read with ``DISC_RATE``
when a window is requested, so a write applies from the next window. The
12,512 TQ of arrival span, the hold after reset, collisions, the deny for an
empty free list, the REGISTER_ACK grant requested after the REGISTER has
left, and the timeouts are the same at both rates, with one exception. A 1G
frame reaches the control plane up to 1,100 cycles after its last
code-group, because the 1G path stores whole frames, so a 1G LLID that sends
no REGISTER_ACK is deregistered from 3,000 TQ after its window end instead of
1,000 TQ. The discovery and REGISTER_ACK grant lengths follow the rate of
their window (`Grant arithmetic`_).

Allocation
~~~~~~~~~~

With the allocator built in (``DBA_EN = 1``), each LLID that is REGISTERED and
has admin enable set in ``LLID_CFG`` (eligible) gets at most one grant per
allocation cycle, sized from its latest REPORT and its rates. LLIDs without
admin enable are left to the host, which can still grant any LLID through
``HGRANT``. Sizes below are in bytes of REPORT units or in TQ, and every
division rounds as written.

A grant of length ``L`` TQ is charged its footprint ``L + OG``, with
``OG = LASER_OFF + GUARD``. The grant needed for ``b`` payload bytes is
``T(b) = LASER_ON + SYNC_TIME + ceil(2 (D + 4C + 2) / 5)`` with
``D = ceil((b + 84) / 8)`` and ``C = ceil(D / 27)``, so ``T(0)`` is a
REPORT-only grant. The footprint of ``b`` bytes is ``F(b) = T(b) + OG``.

Passes start at boundaries. The first boundary is the first cycle after the
sweep, and each later one is the first cycle whose TQ count of
``localTime`` is at or past the previous boundary's TQ count plus the
``DBA_CYCLE`` latched there. The first pass after ``i_rst_n`` starts at LLID
0 with every REPORT, credit and stamp at zero and no LLID eligible in a
previous pass. A pass works as follows, with every value latched at its
boundary. A host write of ``LLID_CFG`` is applied by the pass of the first
boundary at or after the cycle in which the write completes, and a write cut
short by ``i_presetn`` that still reaches the table is applied the same way.

1. Capacity. ``K = DBA_CYCLE - max(0, H - H0)``, where ``H`` is the schedule
   horizon, ``next_free`` (see below) less the TQ count of ``localTime``,
   both as they stood in the cycle before the boundary, and
   ``H0 = max(GATE_LEAD + 200 + 12509, LEAD + 6) + 3277``. That is the
   earliest arrival that every fiber length allows, 12,509 TQ being the
   largest RTT, plus the 4,096 cycles a pass may take to offer its
   requests. ``H - H0`` is
   everything placed beyond that point: the windows that discovery,
   REGISTER_ACK grants and the host placed since the last pass, and any
   excess of earlier passes. ``K`` below zero counts as zero.
2. Demand. For each eligible LLID with guaranteed rate ``g`` and maximum rate
   ``m`` (fields of ``LLID_CFG``), ``Gb = 128 min(g, m)`` and ``Mb = 128 m``
   bytes. Its wanted bytes are ``q = min(R, Mb)`` with ``R`` its latest
   REPORT. Its entitlement is ``E = Gb + c`` with ``c`` its guaranteed
   credit, and its guaranteed bytes are ``gb = min(q, E)``. It wants a grant
   when ``q > 0`` or a poll is due.
3. Poll. A poll is due when the LLID was not eligible in the previous pass,
   or when its age is at least ``min(DBA_POLL >> 11, O >> 13)``, with ``O``
   the timeout that discovery applies (Registers, ``ONU_TIMEOUT``).
   The age is ``localTime[26:11]`` at the boundary less the stamp of its last
   grant, modulo 2^16, in units of 2,048 TQ. The threshold is therefore at
   most 16,382 units, well inside the stamp's range.
4. Guaranteed parts. The LLIDs are visited in rotation order, starting at the
   pass's first LLID ``s``. Each one that wants a grant is served when
   ``F(gb)`` fits in what is left of ``K``, which then shrinks by ``F(gb)``.
   Otherwise it is left out, and the first LLID left out becomes the next
   pass's ``s``. When no LLID is left out, the next pass starts at
   ``s + 1``. The first LLID that wants a grant in a pass is never left
   out: when ``F(gb)`` exceeds ``K`` it is served with footprint ``K`` if
   ``K >= F(0)``, and left out otherwise.
5. Excess. The capacity left, ``X``, is shared among the served LLIDs in up
   to four rounds. An LLID's unmet excess is ``F(q)`` less its footprint so
   far. In each round, with ``n`` served LLIDs having unmet excess, each of
   them gets ``min(unmet, X_r >> ceil(log2 n))`` where ``X_r`` is ``X`` at
   the start of the round. The rounds stop early when ``n`` is zero or the
   share is zero. What is left then goes to the served LLIDs in rotation
   order, each taking up to its unmet excess.
6. Grants. A served LLID's grant is its footprint less ``OG``. A grant of
   ``L`` TQ longer than 65,535 TQ is sent as two grants in one GATE,
   ``ceil((L - OG) / 2)`` and ``floor((L - OG) / 2)`` TQ, placed back to
   back. Each is charged its own ``OG``, so the footprint is unchanged. The
   two bursts carry one burst overhead more than a single grant of ``L``
   would, so they hold fewer bytes than it.
7. Credit and stamps. A served LLID's credit becomes zero and its stamp
   becomes ``localTime[26:11]`` at the boundary. An LLID left out keeps its
   credit plus ``Gb``, up to ``3 Gb``. Every other LLID's credit becomes
   zero. The REPORT of an LLID that is not REGISTERED at the boundary becomes
   zero when the pass reads it, so a new owner of the LLID never inherits it.

A REPORT is not used up by a grant. Every pass takes the latest REPORT of
each LLID, because the REPORT of a grant's burst arrives a whole schedule
horizon after the pass that placed it, and an LLID that waited for it would
lose every other pass. A REPORT that arrives while a pass is running is used
whole: the pass that read its LLID before it arrived uses the older one, and
the next pass uses it.

``DBA_STATUS.OVERLOAD`` shows whether the last pass left an LLID out or
served its first LLID with less than ``F(gb)``, and every such pass sets
``IRQ_STATUS.DBA_OVERLOAD``. When the guaranteed parts of the eligible LLIDs
add up to more than ``K``, they are therefore served in rotation, a
different set each pass, and those left out are served first in the next
pass with their credit.

The allocator's requests are placed by the grant placement rule, which also
places discovery windows, REGISTER_ACK grants and host grants. Requests are
taken one per cycle, discovery and REGISTER_ACK requests first, then the
allocator's, then the host's. A request with ``last`` clear that does not
join an open group opens a GATE group, and only its source is served until
the group closes, so the two halves of a split grant always go out together
in one GATE (unit notes, bat_grant). A request is placed at
``A = max(next_free, now + GATE_LEAD + RTT + 200, now + LEAD + 6)`` (RTT
zero for discovery), where ``now`` is the TQ count of ``localTime`` one
cycle after the request is taken, and ``GATE_LEAD`` and ``LEAD`` are read in
that cycle. The last term lets the burst receiver raise the window's
receiver reset pulse when it comes due (Registers), whatever ``GATE_LEAD``
is. It adds ``max(0, LEAD + 6 - GATE_LEAD - RTT - 200)`` TQ, which is
nothing with the reset values (22 TQ against at least 825 TQ) and 68 TQ for
a discovery window with ``GATE_LEAD`` 0 and ``WIN_TOL`` 255. Its
window ends at ``A + length`` (``A + length + 12512`` for discovery), and
``next_free`` becomes that end plus the gap ``G`` of `Grant arithmetic`_.
Whenever ``next_free`` falls behind ``localTime`` it is moved up to it.

A footprint charges ``OG`` after each grant, but every window takes its
length plus ``G`` of the schedule, and a discovery window 12,512 TQ more.
When ``G`` is larger than ``OG``, each of the allocator's windows takes
``G - OG`` more than its footprint. The difference shows in the schedule
horizon and is charged by the next pass, and the horizon bound below grows by
``n (G - OG)`` for a pass of ``n`` requests.

In the bounds below, each window of another source (discovery, REGISTER_ACK
or host) counts as its length plus ``G``, or the discovery grant plus
``12512 + G`` for a discovery window. They hold while the other sources'
windows add up to at most ``DBA_CYCLE`` in each allocation cycle (so
``DISC_PERIOD`` must be at least the discovery grant plus ``12512 + G`` at the
shortest cycle, 12,748 TQ with the reset values) and the expected-arrival
list has room for a pass's requests:

- The schedule horizon stays below ``H0 + DBA_CYCLE + W``, where ``W`` is the
  largest sum of the other sources' windows placed in one allocation cycle.
- A pass offers its last request at most 4,096 cycles after its boundary.
- An eligible LLID is granted at least every
  ``min(DBA_POLL, O / 4)`` plus the passes that the rotation takes
  to reach it. When the footprints ``F(gb)`` of all eligible LLIDs fit in
  two passes, no LLID therefore waits more than half of ``O`` for
  a grant.

An ONU given ``T(b)`` for ``b`` bytes sends every frame that its REPORT
counted in those ``b`` bytes, with the REPORT.

A 1G LLID is allocated by the same rules with its own sizing. Its REPORTs,
and its rates in ``LLID_CFG``, count line bytes at 1.25 Gb/s. Its grant for
``b`` bytes and its footprint are

    ``T1(b) = LASER_ON_1G + SYNC_TIME_1G + ceil((b + R1) / 2)``,
    ``F1(b) = T1(b) + OG1`` with ``OG1 = LASER_OFF_1G + GUARD``,

where ``R1`` is the REPORT's own line bytes, 84 for an LLID registered
without FEC and 102 with it. ``T1(0)`` is its REPORT-only polling grant, 42
or 51 TQ past the burst overhead. Two line bytes make a TQ, so the 1G sizing
is a shift and needs no divider. In the steps of a pass a 1G LLID's ``F1``
and ``OG1`` stand in for ``F`` and ``OG``, so a split 1G grant halves
``L - OG1``, and a 1G window takes ``G1 - OG1`` beyond its footprint when
``G1`` is larger than ``OG1``. The bound on ``DISC_PERIOD`` above takes
``G1`` for a 1G discovery window.

``F1`` of the largest wanted byte count is 2,260,975 TQ with the largest 1G
overheads, beyond the allocator's 19-bit footprints, so the allocator uses
``min(F1(b), 2^19 - 1)``. The limit is more than twice the longest
allocation cycle, so an LLID held at it still wants more than any capacity,
share or remainder can give, and every grant is that of the exact sum. An
ONU given ``T1(b)`` for ``b`` bytes sends every frame that its REPORT
counted in those ``b`` bytes, with the REPORT. The upstream efficiency target
is measured with 10G LLIDs only.

Burst framing
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - pattern
     - value (bit 0 first)
     - distances
   * - burst delimiter (BD)
     - 66'h3_522B_AA45_E99C_7E50
     - at least 29 from every 66-bit window that overlaps the sync pattern
   * - end delimiter (EBD)
     - 66'h2_2CE3_79BB_167C_A406
     - 42 from the BD, at least 29 from every window that overlaps the sync
       pattern
   * - sync pattern
     - 66'h1_5555_5555_5555_5555
     - alternating, repeated as whole blocks

The receiver accepts a burst delimiter within ``BD_TOL`` bit errors (0 to 8),
which keeps it below half of every listed distance. The end delimiter has
its own threshold, at most ``BD_TOL`` (Upstream burst reception).

Codeword mapping
~~~~~~~~~~~~~~~~

The code is RS(255,223) over GF(2^8) with field polynomial
x^8 + x^4 + x^3 + x^2 + 1 and primitive element alpha = 0x02. The generator is
``g(x) = (x - alpha^0)(x - alpha^1)...(x - alpha^31)``. Symbol ``c[0]`` is the
coefficient of x^254 and is first in the message.

A codeword protects ``k`` data blocks, 27 for every downstream codeword and
every upstream codeword but a burst's last, which has 1 to 27. Each data block
is reduced to 65 bits: block bit 0, then block bits 2 to 65. The ``65k`` bits
are followed by ``pad = 8 S - 65k`` zero bits, where ``S = ceil(65k / 8)``,
and fill symbols ``223 - S`` to 222 of the message, bit ``j`` of that stream
going to bit ``j mod 8`` (least significant first) of its symbol. Symbols 0 to
``222 - S`` are zero. The first transmitted bit therefore always starts a
symbol, whatever ``k`` is. For ``k = 27``, ``S = 220``, pad is 5 bits and three
leading symbols are zero.

The 32 parity symbols follow the data blocks as four parity blocks. Parity
block ``q`` (0 to 3) has sync header 2'b00, 2'b11, 2'b11, 2'b00 for ``q`` = 0
to 3, and its bits ``2 + 8i + b`` carry bit ``b`` of parity symbol
``8q + i``. Leading zero symbols and pad bits are never transmitted. No data
or control block carries the parity headers, so a receiver can find a
codeword's end from them (Upstream burst reception).

Downstream codeword stream
~~~~~~~~~~~~~~~~~~~~~~~~~~

Downstream, codewords follow each other without a gap from the first block
after the sweep. Four parity blocks follow every 27 data blocks. To make room,
the transmitter deletes all-idle blocks: each codeword's parity adds 4 to a
deletion deficit, and each all-idle block that meets a non-zero deficit is
deleted and lowers it by one. The MAC starts a frame only when the deficit will
be zero at its /S/ block, so every /S/ block has the same latency (Lds) to the
PMA. Gap blocks are deleted only between frames, never inside one.

MAC Control holds each frame back by ``P = 4 floor((p + N) / 27)`` idle blocks
after its gap, where ``p`` is the codeword data position (0 to 26) of its /S/
block and ``N`` is the number of blocks from its /S/ block through its last gap
block. The gap averages 12 bytes (9 to 15) by a deficit idle count, and frames
start at byte 0 or 4 of a block (MPCP frames at byte 0 of slot 0).

Upstream burst reception
~~~~~~~~~~~~~~~~~~~~~~~~

A burst is accepted when its delimiter's arrival is within ``WIN_TOL`` TQ of a
window's expected delimiter arrival, measured to the line bit with both ends
included (``|arrival - expected| <= 165 WIN_TOL`` line bits). A discovery
window accepts any delimiter from its start less ``WIN_TOL`` to its end plus
``WIN_TOL``, and any number of them. A delimiter outside every window is an
unexpected burst: it is discarded and counted. A unicast window that ends
(``localTime`` past its end plus ``WIN_TOL``) without a delimiter is a missed
burst, counted unless its GATE was cancelled. A
burst in the window of an LLID that is neither REGISTERING nor REGISTERED is
discarded and counted. Two bursts that overlap in a discovery window are
counted as a collision when they show as a delimiter inside a burst, other
than inside an end delimiter that ends it in the case given below, or as
signal detect without a delimiter.

The blocks of an accepted burst follow its delimiter back to back, and their
codeword positions count 0 to 30 from the first of them. A full codeword has
its data at positions 0 to 26 and its parity at 27 to 30. A burst's last
codeword of ``k`` data blocks has its parity at positions ``k`` to ``k + 3``
and its end delimiter at ``k + 4`` (position 0 when ``k`` is 27). The burst's
limit is its window's end plus ``WIN_TOL``. A line bit is within the limit
when it arrives no later than that time, and a block is within the limit when
its first bit is.

The receiver examines the burst block by block, in line order. Let N be a
block at codeword position 5 to 30, or at position 0 other than the burst's
first block, and let P0 to P3 be the four blocks before it. The first N that
meets either rule below ends the burst's last codeword, with P0 to P3 as its
parity:

- End delimiter. N is within ``T`` bit errors of the end delimiter and P3 is
  within the limit. When the sync headers of P0 to P3 differ from 00, 11, 11
  and 00 in at most one bit, ``T`` is ``BD_TOL`` for N at position 5 to 30
  and ``min(BD_TOL, 3)`` for N at position 0. Otherwise ``T`` is
  ``min(BD_TOL, 2)``.
- Parity headers. P0 to P3 have the sync headers 00, 11, 11 and 00, P0 is at
  position 1 to 26, P3 is within the limit, and the sync header of N is not
  11.

That codeword goes to the decoder whole, as at an end delimiter, and nothing
from N on is passed on. The burst ends normally when N is an end delimiter
whose last bit is within the limit. Otherwise the burst stays open, with no
end delimiter looked for, until it is cut at the limit and counted in
``BURST_CUT``, or a new delimiter ends it first. An end delimiter that ends 1
to 131 line bits past the limit therefore delivers the whole burst but counts
as a cut. In a discovery window, a delimiter that starts inside the end
delimiter that is the N of the burst before it begins a new burst and counts
no collision, and it does not end that burst first, provided the receiver
keeps that end delimiter's block pair for the older burst. Blocks 2i and
2i + 1 of a burst form a pair, which is kept when its first block starts
before W + 66 bits, W being the start of the 132-bit word that carries the
new delimiter's first bit (bat_us_sync in the unit notes, Special cases). So when that end delimiter ends past the
limit, the older burst still counts its cut, and the limit cuts the new burst
as well. When the pair is not kept, the end delimiter is never examined, and
the delimiter counts a collision and ends the older burst as any delimiter
inside a burst does. A discovery burst whose N follows parity headers does not stay
open. It ends at N, or at the limit when that comes before the last bit of N,
and is counted in ``BURST_CUT`` either way, so a later delimiter in the same
window starts a new burst and counts no collision.

A burst with no such N is cut at the limit and counted in ``BURST_CUT``. It
passes on only its blocks within the limit. A full codeword whose fourth
parity block is within the limit is passed on whole, and a codeword that
these blocks leave unfinished is passed on marked and counted in
``FEC_CW_FAIL``.

The parity headers are not covered by the code, so their rule is written to
need four header bit errors before it ends a burst early. The header of N is
checked because three errors in the data blocks before a first parity block
would otherwise complete the pattern with it. At a line bit error ratio ``p``
about ``25 p^4`` of codewords are ended early in this way, one in 4 x 10^10 at
10^-3 (about every two hours of full upstream traffic) and one in 4 x 10^14 at
10^-4. The blocks after such a codeword are lost and the burst shows as cut.
When a burst's end delimiter is lost, a last codeword of 1 to 26 data blocks
is kept only when its fourth parity block is within the limit, its four
parity headers are intact and N does not read 11.

A scrambled data block carries the end delimiter's sync header, so the full
``BD_TOL`` is given only after parity headers. Four data or control blocks
are 4 header bit errors from the parity headers, and the threshold of one
error stays below half of that. The threshold of 2 without parity headers,
like ``BD_TOL``, stays far below half of the end delimiter's distances from
the BD and the sync pattern. Position 0 after a full codeword is the one
place where true parity headers are followed by a data block, so there the
threshold is at most 3. With random scrambled payloads, an error-free burst can
still end early in two ways:

- A data block at position 0 after a full codeword is within
  ``min(BD_TOL, 3)`` bit errors of the end delimiter. At ``BD_TOL`` 3 and
  above that happens to 2.4 x 10^-15 of full codewords (about every 2.6
  years of full upstream traffic).
- A block at position 5 to 30 ends it only within 2 bit errors, which
  happens to 2.5 x 10^-15 of codewords (about every 2.5 years).

Such a burst ends normally, not as a cut, and its blocks from N on are lost.
Line errors that bring data headers within one bit of the parity headers add
less than 10^-15 of codewords at a bit error ratio of 10^-3. The rule also
misses an end delimiter with more than 2 bit errors when two of its eight
parity header bits are hit as well, which happens to about 1.3 x 10^-9 of
bursts at 10^-3, and an end delimiter at position 0 with more than 3 bit
errors, about 6.9 x 10^-7 of bursts whose last codeword is full at 10^-3
(7 x 10^-11 at 10^-4).

A full last codeword's parity is known by its position, so it is kept whole
whenever its fourth parity block is within the limit. When its end
delimiter is missed, the end delimiter and the blocks after it are passed on
as further codewords until a parity-header end or the limit, and the burst
counts in ``BURST_CUT``. No block of the burst is lost. The further
codewords hold the end delimiter and whatever the line carried after the
burst, which the OLT does not rely on, so the FEC counts they add
(``FEC_CW_OK``, ``FEC_CW_CORR``, ``FEC_SYMBOLS`` or ``FEC_CW_FAIL``) and the
drop counts of what the MAC finds in them depend on the line. A quiet line
after the burst, for example, makes the first of them a correctable
codeword.

Every codeword is decoded when its first block arrives at least 34 line
blocks (17 cycles) after the first block of the codeword two places before it
and fewer than 8 bursts started in the 54 cycles before its burst. Bursts in
separate windows always keep to this, because of the gap between windows
(`Grant arithmetic`_). Cut, truncated and colliding bursts can bring codewords closer.
Whether such a codeword is decoded, or passed on marked and counted in
``FEC_CW_FAIL``, then follows the decoder's lane rule in the unit notes
(bat_us_fec, Lanes). The frames of a marked codeword are delivered with TUSER
error or dropped, exactly as for a codeword that cannot be corrected.

``o_pma_rx_reset`` gives each window, cancelled ones included, one pulse of 8
cycles. The pulse rises in the first cycle that meets all of these:

- its ``localTime`` has reached the window's start less ``LEAD``,
- no accepted burst holds the reset off in it,
- it is at least 9 cycles after the previous pulse rose.

An accepted burst holds the reset off from the 6th cycle after the cycle whose
``i_pma_rx_data`` held the first bit of its delimiter, up to and including the
7th cycle after its end cycle. The end cycle is the cycle whose
``i_pma_rx_data`` held the last bit of its end delimiter, or for a cut burst
the first cycle whose ``localTime`` is past the window end plus ``WIN_TOL``. A
discovery burst that ends at N after parity headers takes the cycle that held
the last bit of N, unless its limit came first. A discovery burst truncated
by the next delimiter holds the reset off until the next burst does.
Unexpected and discarded bursts never hold it off. A window's pulse is left
out when a delimiter within its tolerance had its first bit at
``i_pma_rx_data`` 6 or more cycles before the cycle in which the pulse would
rise.

1.25 Gb/s upstream
------------------

ONUs that send upstream at 1.25 Gb/s share the PON with the 10.3125 Gb/s
ONUs. Upstream is still one schedule. Windows of both rates are placed by one
rule, sit in one expected-arrival list in time order and never overlap, so
the OLT receives one burst at a time, at the rate of the window it is in. An
LLID's rate is fixed when it registers, and every window carries the rate of
its LLID (or of its discovery window). The 1.25 Gb/s line format below is the
project's own. It follows 1000BASE-X (IEEE Std 802.3, clause 36) where that
standard has an answer, and carries no conformance claim.

The build parameter ``US1G_EN`` is 1 in the full and allocator builds and 0
in the reduced build. With ``US1G_EN = 0``, ``i_pma_rx1g_data`` is not read,
``o_pma_rx_rate`` is held at 0, every window is received at 10.3125 Gb/s and
the counters of this section read zero.

Receiver
~~~~~~~~

The dual-rate burst-mode receiver has a second output, ``i_pma_rx1g_data``,
retimed into ``i_clk`` like the 10G word. Bit ``i`` of it arrived ``i`` UI
after the cycle's ``localTime``. A cycle is 16 UI, a fifth of a TQ is 4 UI and
a TQ is 20 UI, so 16 UI x 78.125 MHz is exactly 1.25 Gb/s and a 1.25 Gb/s
arrival time is ``{tq, fifth, UI}`` with the UI from 0 to 3. Signal detect
``i_pma_rx_sd`` is shared by both rates.

``o_pma_rx_rate`` selects the receiver's rate. It changes only in the cycle in
which ``o_pma_rx_reset`` rises, to the rate of the window that the pulse
belongs to, and holds until the next pulse. The pulse rule of `Upstream burst
reception`_ and its lead therefore also cover the rate switch. A window whose
rate differs from the rate in use always gets its pulse, and the rule that
leaves a pulse out does not apply to it. ``o_pma_rx_rate`` is 0 from the first
cycle of ``i_rst_n`` until the pulse of the first 1.25 Gb/s window.

The 10G receiver examines ``i_pma_rx_data`` only in cycles in which
``o_pma_rx_rate`` is 0, other than the 8 cycles of a pulse in which
``o_pma_rx_rate`` falls from 1 to 0. The 1G receiver still reports on the
words before that pulse up to the pulse's 7th cycle, and leaving the pulse
out of the search keeps the two receivers from counting in one cycle. The
receiver is in reset during the pulse, so only a burst sent outside every
grant can go uncounted. The 1G receiver examines ``i_pma_rx1g_data`` only in
cycles in which ``o_pma_rx_rate`` is 1 and ``o_pma_rx_reset`` is low, and
starts a new search for comma lock after every pulse. Neither counts anything
from its input in the other cycles, so during a 1G window the 10G delimiter
search and its signal detect rule count nothing, and outside 1G windows the
1G receiver counts nothing.

Code-groups
~~~~~~~~~~~

The line carries 8b/10b code-groups with running disparity, as in
1000BASE-X. A code-group is 10 consecutive UI, sent as bits ``a b c d e i f g
h j`` with ``a`` first, and may start at any bit of a word. Data code-group
``Dx.y`` carries the byte whose bits [4:0] are ``x`` and [7:5] are ``y``. The
format uses the 256 data code-groups and the six special code-groups below,
each in the column of the current running disparity.

.. list-table::
   :header-rows: 1
   :widths: 14 22 22 42

   * - code-group
     - running disparity negative
     - running disparity positive
     - use
   * - K28.5
     - ``001111 1010``
     - ``110000 0101``
     - first code-group of /I/, holds the comma
   * - K27.7
     - ``110110 1000``
     - ``001001 0111``
     - /S/
   * - K28.2
     - ``001111 0101``
     - ``110000 1010``
     - /SF/
   * - K29.7
     - ``101110 1000``
     - ``010001 0111``
     - /T/
   * - K23.7
     - ``111010 1000``
     - ``000101 0111``
     - /R/
   * - K30.7
     - ``011110 1000``
     - ``100001 0111``
     - /V/

The running disparity is updated after every received code-group, valid or
not, by the sub-block rule of 1000BASE-X: after the 6-bit and again after
the 4-bit sub-block it becomes positive when the sub-block has more ones than
zeros or is ``000111`` or ``0011``, negative when it has more zeros than ones
or is ``111000`` or ``1100``, and otherwise stays. At comma lock the
receiver takes the running disparity that follows the third K28.5 of the
lock (below), and after preamble byte 4 of a frame it takes a fixed value
(Reception).

A received code-group that is not one of the 256 data code-groups or the six
special code-groups in the column of the current running disparity is
invalid. It is a disparity error when it is one of them in the other column,
and a code violation otherwise. Both are invalid code-groups, and the text
below does not distinguish them except for the byte that a frame takes: a
disparity error stands for the byte of its table entry (0x00 when that entry
is a special code-group), a code violation and every special code-group
inside a frame's bytes stand for 0x00. A K28.5 at an
odd position is also invalid.

Ordered sets
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 26 12 42

   * - ordered set
     - code-groups
     - position
     - use
   * - /I/ idle
     - K28.5 D5.6 (/I1/) or K28.5 D16.2 (/I2/)
     - even
     - between frames and in the sync time. /I1/ is sent when the running
       disparity is positive before it and /I2/ otherwise, so the disparity
       is negative after every /I/.
   * - /S/ start
     - K27.7
     - even
     - byte 0 of a plain frame
   * - /SF/ FEC start
     - K28.2
     - even
     - byte 0 of an FEC frame
   * - /T/ terminate
     - K29.7
     - any
     - ends a plain frame, ends the data of an FEC frame, and follows the
       parity of an FEC frame
   * - /R/ carrier extend
     - K23.7
     - any
     - follows each /T/, and once more after the last /T/ of a frame when
       the /I/ after it would otherwise start at an odd position
   * - /V/ error propagation
     - K30.7
     - any
     - in place of a byte of a frame that the ONU knows to be bad

Positions count code-groups from the start of the burst, two to a TQ. Every
ordered set of an even position starts on a TQ boundary of ONU time, so every
/S/ and /SF/ leaves the ONU at a whole TQ.

Burst and frames
~~~~~~~~~~~~~~~~

An ONU turns its laser on at the start time of its grant and counts
code-group positions from it. What it sends during ``LASER_ON_1G`` is not
defined. It then sends /I/ for ``SYNC_TIME_1G`` TQ, starting with negative
running disparity, for the receiver's gain, clock recovery and comma
alignment. Its first frame starts at ONU time start + ``LASER_ON_1G`` +
``SYNC_TIME_1G``. Frames follow with their gaps, and the laser goes off after
the gap of the last frame, which ends within the grant. There is no burst
delimiter and no end delimiter. A unicast burst always carries at least its
REPORT.

A plain frame of ``L`` bytes (DA to FCS) is sent as:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - positions from the /S/
     - content
   * - 0
     - /S/
   * - 1 to 7
     - bytes 1 to 7 of the `LLID preamble`_
   * - 8 to ``7 + L``
     - DA to FCS
   * - ``8 + L``
     - /T/
   * - ``9 + L``, and ``10 + L`` when ``L`` is odd
     - /R/
   * - then
     - /I/, at least five, up to the next start

The gap from the last FCS byte to the next start is at least 12 code-groups,
so with the shortest gap a plain frame takes ``20 + L + (L mod 2)``
code-groups: 84 for a 64-byte frame and 2,020 for a 2,000-byte frame. Every
start follows at least one /I/.

FEC frames
~~~~~~~~~~

FEC is optional per ONU. An ONU uses it when its REGISTER asks for it (the
FEC request flag), and a discovery burst may carry either kind of frame. The
receiver tells the two kinds apart by their start and needs no setting.

The code is RS(255,239) over the field of `Codeword mapping`_ (field
polynomial x^8 + x^4 + x^3 + x^2 + 1, alpha = 0x02) with the generator
``g(x) = (x - alpha^0)(x - alpha^1)...(x - alpha^15)``. It corrects up to 8
symbol errors. The code protects the ``m = L + 7`` bytes from preamble byte 1
to the last FCS byte. /SF/ is in no codeword. These bytes are cut into
``n = ceil(m / 239)`` blocks, block ``j`` holding bytes ``239 j`` to
``min(239 j + 238, m - 1)``, so every block but the last has 239 bytes and the
last has ``k = m - 239 (n - 1)`` (1 to 239). A block of ``k`` bytes is the
shortened codeword whose message symbols 0 to ``238 - k`` are zero and whose
symbols ``239 - k`` to 238 are its bytes in order. Symbol ``c[0]`` is the
coefficient of x^254, as at 10G, and a symbol's value is its byte. The 16
parity symbols ``c[239]`` to ``c[254]`` of each block are sent as bytes in that
order. A 2,000-byte frame has ``m = 2007`` and 9 blocks, the last of 95 bytes.

An FEC frame of ``L`` bytes is sent as:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - positions from the /SF/
     - content
   * - 0
     - /SF/
   * - 1 to ``m``
     - LLID preamble bytes 1 to 7, then DA to FCS
   * - ``m + 1``, ``m + 2``
     - /T/ /R/, the end of the data
   * - ``m + 3`` to ``m + 2 + 16 n``
     - parity of block 0, then of block 1, and so on
   * - ``m + 3 + 16 n``
     - /T/
   * - then
     - /R/, and a second /R/ when ``L`` is odd, then /I/, at least five,
       up to the next start

The gap from the last parity byte to the next start is at least 12
code-groups, so with the shortest gap an FEC frame takes
``22 + L + 16 n + (L mod 2)`` code-groups: 102 for a 64-byte frame and 2,166
for a 2,000-byte frame.

Single code-groups are not enough to delimit frames, because one line bit
error in them would lose a frame that the code could have corrected, or a
whole burst when it hit the burst's first start. The receiver therefore finds
them as follows:

- Starts. At an even position outside a frame, the 50 UI from the first bit
  of the code-group on are compared with two patterns, the start code-group
  in the negative column followed by D21.2, D21.6, D21.2 and D21.2
  (preamble bytes 1 to 4)::

      plain start  1101101000 1010100101 1010100110 1010100101 1010100101
      FEC start    0011110101 1010100101 1010100110 1010100101 1010100101

  A match within 3 bit errors is a start of that kind. The two patterns are
  7 bit errors apart, and each is at least 14 bit errors from every other 50
  UI that an error-free line carries at an even position outside a frame,
  so every distance stays above twice the tolerance. Starts are not looked
  for inside a frame, so payload never opens or ends a frame.
- End of the data. The data end at the first code-group after at least one
  data byte whose 20 UI, with the code-group after it, are within 1 bit
  error of /T/ /R/ in either column (``1011101000 1110101000`` or its
  complement). Two data code-groups are at least 2 bit errors from /T/ /R/.
- End of the frame. The frame ends after exactly ``16 n`` parity bytes, with
  ``n`` from the byte count at the end of the data. The /T/ after the parity is
  part of the gap and is not looked for.

A start is lost only with 4 bit errors in its 50 UI, about 2 x 10^-11 of
frames at a bit error ratio of 10^-4. At that ratio a 2,000-byte FEC frame
loses the end of its data, to one bit error that makes a false end or two
that hide the true one, in about 1.4 x 10^-5 of frames. The noise after a
burst opens no frame, because it matches a start pattern at an even position
only about once in 5 x 10^10.

Comma lock
~~~~~~~~~~

The receiver searches every UI offset for K28.5, in cycles in which signal
detect, as ``bat_sync`` passes it on, is high. It locks at the third K28.5
of a row in which each follows the previous one exactly 20 UI later and the
code-group between them is D5.6 or D16.2 in the running disparity that the
K28.5 leaves. The K28.5 positions are then even positions, and the alignment
holds until lock is lost. The burst's first frame must therefore follow at
least 3 TQ of /I/ that the receiver passes on intact.

Lock is lost by strikes. Every invalid code-group adds a strike, and every
run of four valid code-groups removes one, down to zero. The fourth strike
loses lock. A single error therefore costs nothing, while the noise after a
burst loses lock within a few code-groups. While locked, a K28.5 at another
alignment is just an invalid code-group.

Reception
~~~~~~~~~

A 1G burst starts when the receiver locks. The first start of the burst
(/S/ or FEC start) decides it:

- In a unicast 1G window the burst is accepted when the first UI of its first
  start arrives within ``WIN_TOL`` TQ of the window's expected start, window
  start + ``LASER_ON_1G`` + ``SYNC_TIME_1G``, with both ends included
  (``|arrival - expected| <= 20 WIN_TOL`` UI), and no later than the
  window's limit (below).
- In a discovery 1G window every burst whose first start arrives from the
  window start less ``WIN_TOL`` to its end plus ``WIN_TOL`` is accepted, and
  any number of them.
- A first start outside these spans, or in a cancelled window, or a second
  burst in a unicast window that has accepted one, is an unexpected burst,
  counted in ``BURST_UNEXPECTED``. A first start in the window of an LLID that
  is neither REGISTERING nor REGISTERED is counted in ``BURST_DEREG`` instead.
  The state that counts is the one the LLID has in the cycle in which the
  start is decided (below). Either way the burst is discarded to its end.
- A unicast 1G window whose limit passes with no burst accepted or counted
  in ``BURST_DEREG`` is missed and counted in ``BURST_MISSED``, unless its
  GATE was cancelled.

A burst is decided by its first start alone. When the first start of a
unicast burst is lost, any later start is at least 42 TQ late, outside the
tolerance unless ``WIN_TOL`` is 42 or more, so the burst is discarded as
unexpected and its window counted as missed, as at 10G when a burst
delimiter is lost. The lock time is not used
instead, because lock comes anywhere in the sync time, depending on how long
the receiver takes to settle.

The limit of a window is its end plus ``WIN_TOL``. A code-group is within the
limit when its first UI arrives no later than that time. An accepted burst
delivers every frame whose start is within the limit. A frame whose last
code-group (the /T/ of a plain frame, the last parity byte of an FEC frame)
is not within the limit is cut: it is ended with an error and dropped, and
the burst counts once in ``BURST_CUT``. A cut frame keeps only the bytes
whose code-groups are within the limit. An FEC frame cut in its parity thus
leaves its block incomplete, even when only the 16th parity byte starts past
the limit, and a frame whose preamble byte 1 is past the limit has no byte
at all. A start of the burst past the limit also counts the burst as cut,
once, and its frame is not taken. The burst then stays discarded to its end.
A frame still open at the limit is cut, whatever follows. Code-groups past
the limit end no frame early, count no collision and nothing in
``US1G_CODE_ERR``, so a K28.5 just past the limit cuts the frame. After a
cut nothing more of the burst is counted, orphan runs included.

A burst ends at the first of these:

- lock is lost,
- signal detect is low, from the cycle in which ``bat_sync`` passes on the
  low level (2 cycles after the first cycle whose clock edge samples
  ``i_pma_rx_sd`` low), and code-groups whose last UI arrived in that cycle
  or later are not part of the burst,
- the receiver reset pulse of the next window rises.

The code-group that loses lock is the burst's last, and counts in
``US1G_CODE_ERR`` when it is inside a frame. A frame still open when its
burst ends is ended with an error. The dark line after a burst therefore
counts nothing, and a later burst in the same discovery window locks afresh
and is accepted on its own.

A start counts only when its burst is still open after the fourth
code-group after it, so that all of its 50 UI are part of the burst. A start
cut short by lost lock, by signal detect or by a pulse is ignored, and it is
not a start found for the signal detect rule of discovery windows below. The
limit does not end a burst in this sense, so a start within the limit is
decided whatever follows the limit.

All 50 UI of a start are taken as the start. The start code-group (/S/ or
/SF/) is not a byte of its frame, and preamble bytes 1 to 4 take their
known values (0x55, 0xD5, 0x55 and 0x55) whatever was received. Bit errors
in the 50 UI fall under the start's tolerance. None of the rules for the
code-groups of a frame applies to these five, so they never mark the frame
bad or end it, are not counted in ``US1G_CODE_ERR`` and count as valid for
the strikes of comma lock. In an FEC frame the four bytes enter block 0
with their known values, so a bit error in them is never a symbol error of
the codeword. The running disparity after preamble byte 4 is set to the
value that the error-free start leaves, negative after a plain start and
positive after an FEC start, whatever the received code-groups left. Both
start code-groups are sent after an /I/, in the negative column, and D21.2
and D21.6 are neutral. A bit error in the 50 UI therefore never turns a
later code-group of the frame into a disparity error.

Inside a plain frame an invalid code-group, a /V/ or a special code-group
other than /T/ marks the frame bad, and a K28.5 at an even position ends it
early. A K28.5 counts in either column, so one with a disparity error also
ends the frame. A /T/ ends a plain frame only when it is valid in the
current column, and one with a disparity error is an invalid code-group of
the frame. Inside an FEC frame every code-group of the data and of the parity
other than the end of the data is a byte, an invalid one is left to the
decoder, and a /V/ marks the frame bad. A K30.7 in the other column is a
disparity error, not a /V/, so it is left to the decoder too. Only the end of its burst and the
length limit below end an FEC frame early, because a K28.5 or K28.2 is one
bit error from several data code-groups, and ending the frame there would
lose a frame that the code corrects. A frame is also bad when its length
``L`` is under 64 or over 2,000 bytes. A frame that reaches 2,008 bytes from
preamble byte 1 without an end is ended there. A frame ended early or at
this limit keeps the code-groups after it up to the next start or the next
K28.5 at an even position, so that the rest of a frame split by a bit error
is not counted again.

Outside a frame, 16 data code-groups in a row are the bytes of a frame whose
start was lost. They begin an orphan run, which lasts to the next start,
K28.5 at an even position or end of the burst.

In a burst that is not discarded, every frame that is bad, ended early,
ended with its burst or cut, and every orphan run, is dropped and counted in
``US_CODE_DROP``. An orphan run before the first start of its burst counts on
the port only, because no window has accepted the burst yet. It counts
whatever that start then decides, an unexpected or deregistered burst
included, because the run ends before the start is decided. The limit does
not apply to orphan runs, so one that ends past the limit of an accepted
burst still counts, unless a cut came before it.

In a discovery window a frame counts one ``COLLISION`` when, while it is open,
lock is lost, or (in a plain frame) an invalid code-group or a special
code-group other than /T/ is received. Signal detect that falls before the
limit of a 1G discovery window, with no start found in the window while it
was high, also counts one ``COLLISION``, as at 10G. Bursts that overlap
exactly, so that the receiver never locks, show this way. Nothing else counts
a collision.

Frames that pass these rules are decoded (plain frames pass the decoder
unchanged) and then checked and delivered as at 10G (bat_us_mac in the unit notes): preamble CRC-8, LLID
against the window's LLID (or the broadcast LLID in a discovery window), and
FCS, in that order and after correction. A frame with a byte in a codeword
that the decoder could not correct is dropped if it fails FCS, and otherwise
delivered with TUSER error and counted in ``US_FEC_MARKED``. An MPCP frame in
such a codeword is dropped and counted as at 10G. A codeword passes when its error locator has as
many roots as its degree, all in transmitted positions, and only passing
codewords are corrected.

A first start is decided in the 8th cycle after the cycle whose
``i_pma_rx1g_data`` held the last UI of the code-group after it (preamble
byte 1), which is the 9th or 10th cycle after the cycle that held its first
UI. The last of its 50 UI can arrive 4 cycles after the first, and decoding
and delineation take 6 more cycles.

The receiver reset rule of `Upstream burst reception`_ applies with the first
start of a 1G burst in place of the delimiter. An accepted 1G burst holds the
reset off from the 11th cycle after the cycle whose ``i_pma_rx1g_data`` held
the first UI of its first start, up to and including the 7th cycle after its
end cycle. The end cycle is the cycle whose ``i_pma_rx1g_data`` held the last
UI of the code-group that lost lock, the cycle in which signal detect is seen
low as above, or the first cycle whose ``localTime`` is past the limit,
whichever comes first. When the first of these cycles comes after the last,
the burst holds nothing, which happens only near the limit or when lock is
lost within a few code-groups of the start. A 1G window's pulse is left out
when its rate is the rate in use and a first start within its tolerance had
its first UI at ``i_pma_rx1g_data`` 11 or more cycles before the cycle in
which the pulse would rise. A first start of an inactive LLID leaves the
pulse out from the cycle in which it is decided, and an unexpected first
start leaves no pulse out. Placement never puts a pulse that soon after a
first start within tolerance, so neither case shows at the ports.

Timestamps and RTT
~~~~~~~~~~~~~~~~~~

The timestamp of an upstream MPCPDU at 1.25 Gb/s is the ONU's ``localTime``
at the /S/ or /SF/ of its own frame, a whole TQ. The OLT measures RTT as the
arrival time of the first UI of that start at ``i_pma_rx1g_data``, less the
timestamp, rounded to the nearest TQ (9 UI and fewer past a TQ round down,
10 and more round up). It includes Lds, as at 10G, and placement uses it
unchanged.

Output
~~~~~~

The 1G receiver is store-and-forward, because a frame is checked whole after
its last codeword is corrected. The outcome of every frame (delivered to the
output buffer, dropped with a count, or passed to the control plane) is known
at most 1,100 cycles after the cycle whose ``i_pma_rx1g_data`` held its last
code-group. The figure holds for back-to-back 64 to 2,000-byte frames at the
full line rate, with and without FEC, and the tests print the largest delay
measured.

The AXI-S output takes whole frames from the 10G and 1G output buffers in
turn, at frame boundaries. Frames of one LLID leave in the order they
arrived, because an LLID has one rate. The order of frames of different LLIDs
is free: a 1G frame can leave after a 10G frame that arrived later. The
output buffers are separate, and each drops whole frames under client
backpressure as at 10G. With ``i_us_tready`` held high neither drops a frame.

Counters
~~~~~~~~

The port counters and per-LLID counters of the upstream (``BURST_*``,
``COLLISION``, ``US_*``) count events of both rates with the definitions of
this section, and a 1G LLID's events go to its own per-LLID counters as at
10G. The 10G FEC counters (``FEC_CW_OK``, ``FEC_CW_CORR``, ``FEC_CW_FAIL``,
``FEC_SYMBOLS``) count only 10G codewords. The 1G path adds five port
counters, whose register addresses are given with the 1G registers:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - counter
     - counts
   * - ``US1G_CODE_ERR``
     - invalid code-groups (code violations and disparity errors) inside
       frames of accepted 1G bursts, in the data and parity of FEC frames
       included
   * - ``FEC1G_CW_CORR``
     - 1G codewords that passed with at least one symbol corrected
   * - ``FEC1G_SYMBOLS``
     - symbols corrected in 1G codewords, parity included
   * - ``FEC1G_CW_FAIL``
     - 1G codewords not correctable
   * - ``US1G_BUF_DROP``
     - 1G frames dropped because the frame buffer or the frame queue was
       full, which never happens at the line rate

A 1G codeword is one block of an FEC frame of 64 bytes or more (``m`` of 71
or more). It is decoded and counted once all 16 of its parity bytes have
arrived, also when its frame is then dropped. A block whose parity the end
of its frame cuts short, or the limit (Reception), is neither decoded nor
counted. An FEC frame under 64 bytes is bad, and none of its blocks is
decoded or counted. No frame that passes is that short, and leaving them
out keeps the decoder ahead of any line, so no 1G codeword is ever lost
inside the receiver.

An event of a 1G frame is counted on the port in the cycle in which the 1G
receiver decides it, which for a delivered frame is when the client takes its
last beat as at 10G. Its per-LLID count can follow up to 16 cycles later
(Per-LLID counters).

Resets
~~~~~~

``i_rst_n`` resets the whole 1G path. Frames in its buffers are lost without
a count, ``o_pma_rx_rate`` is 0, and after the sweep no frame from before the
reset leaves. During the sweep ``i_pma_rx1g_data`` is not examined.
``i_presetn`` does not touch the 1G path.

Registers
---------

Registers are 32 bits wide at word addresses. Flop registers complete with no
wait state. RAM windows (addresses 0x1000 and up) complete within 8 wait states
whatever the traffic. A read of an undefined address, a write to a read-only
address and a RAM window access during the sweep complete with PSLVERR and read
zero. Every field not listed reads zero. Configuration is reset by ``i_rst_n``
only.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ID
     - RO
     - 0xBA70_0101
     - [31:16] block identifier 0xBA70, [15:8] major and [7:0] minor version
       (1.1)
   * - 0x0004
     - CTRL
     - RW
     - 0
     - [0] DISC_EN: open discovery windows; [2:1] DISC_RATE: rate of the
       discovery windows, 0 10G only, 1 1G only, 2 both in turn (Upstream
       rates); [3] FEC_1G: ask newly registered 1G ONUs to send with FEC;
       [8] CNT_CLEAR: write 1 to clear every port counter, reads zero
   * - 0x0008
     - STATUS
     - RO
     - 1
     - [0] SWEEP_BUSY; [1] FEC_FATAL (sticky until ``i_rst_n``); [2]
       DISC_HOLD: discovery held closed after reset; [3] SCHED_BUSY: the
       schedule is busy (Grant arithmetic)
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - 0
     - [0] REG_DONE, [1] DEREG, [2] FEC_FATAL, [3] DENY, [4] GATE_CANCEL,
       [5] BURST_MISSED, [6] BURST_UNEXPECTED, [7] HGRANT_OVERFLOW,
       [8] DBA_OVERLOAD
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per IRQ_STATUS bit
   * - 0x0018
     - LAST_LLID
     - RO
     - 0
     - [7:0] last LLID registered, [23:16] last LLID deregistered
   * - 0x001C
     - LOCAL_TIME
     - RO
     - 0
     - ``localTime`` in TQ
   * - 0x0020
     - OLT_MAC_LO
     - RW
     - 0x0000_0001
     - OLT MAC address bits [31:0]
   * - 0x0024
     - OLT_MAC_HI
     - RW
     - 0x0000_02BA
     - [15:0] OLT MAC address bits [47:32]
   * - 0x0030
     - LASER_ON
     - RW
     - 32
     - [15:0] laser on time, TQ
   * - 0x0034
     - LASER_OFF
     - RW
     - 32
     - [15:0] laser off time, TQ
   * - 0x0038
     - SYNC_TIME
     - RW
     - 50
     - [15:0] sync pattern time, TQ
   * - 0x003C
     - GUARD
     - RW
     - 4
     - [15:0] guard band, TQ
   * - 0x0040
     - WIN_TOL
     - RW
     - 2
     - [7:0] arrival tolerance, TQ
   * - 0x0044
     - BD_TOL
     - RW
     - 4
     - [3:0] burst delimiter bit errors tolerated, 0 to 8
   * - 0x0048
     - GATE_LEAD
     - RW
     - 625
     - [15:0] least time from a GATE's timestamp to its first start, TQ
   * - 0x004C
     - DISC_PERIOD
     - RW
     - 1,000,000
     - discovery window period, TQ. A window is requested once the time
       since the last request, modulo 2^32, is at least ``DISC_PERIOD`` as
       an unsigned number, and this time runs on while ``DISC_EN`` is
       clear. After ``DISC_EN`` is set the first window therefore comes
       ``DISC_PERIOD`` after the last one, or at once if that time has
       passed or there was none since ``i_rst_n``. With 0 the windows follow
       each other as fast as they are placed
   * - 0x0050
     - DISC_LEN
     - RW
     - 200
     - [15:0] least discovery grant length, TQ (Grant arithmetic)
   * - 0x0054
     - ONU_TIMEOUT
     - RW
     - 3,125,000
     - MPCP timeout of the OLT and the ONUs, TQ (50 ms). Discovery applies
       ``O = min(ONU_TIMEOUT, 2^27 - 2^14)`` (about 2.1 s), because the
       16-bit last-seen times compare within half their range
   * - 0x0058
     - ACK_LEN
     - RW
     - 100
     - [15:0] least length of the REGISTER_ACK grant, TQ (Grant
       arithmetic)
   * - 0x005C
     - RX_RESET_LEAD
     - RW
     - 16
     - [15:0] receiver reset lead before a window, TQ
   * - 0x0060
     - US_SEED_LO
     - RW
     - 0xFFFF_FFFF
     - upstream scrambler seed bits [31:0]
   * - 0x0064
     - US_SEED_HI
     - RW
     - 0x03FF_FFFF
     - [25:0] upstream scrambler seed bits [57:32]
   * - 0x0070
     - HGRANT
     - WO
     - n/a
     - push a host grant request: [15:0] length TQ, [23:16] link index,
       [31] last of its GATE group
   * - 0x0074
     - HGRANT_STATUS
     - RO
     - 0
     - [4:0] host grant FIFO level, [8] full
   * - 0x0078
     - DEREG
     - WO
     - n/a
     - [7:0] link index to deregister
   * - 0x0080
     - DBA_CYCLE
     - RW
     - 62,500
     - [16:0] allocation cycle, TQ, 15,625 to 125,000 (250 us to 2 ms); a
       write whose whole 32-bit value, after its byte strobes, lies outside
       that range stores the nearer limit
   * - 0x0084
     - DBA_POLL
     - RW
     - 312,500
     - polling interval for eligible LLIDs with nothing queued, TQ, used in
       units of 2,048 TQ
   * - 0x0088
     - DBA_STATUS
     - RO
     - 0
     - [0] OVERLOAD: the last pass left an LLID out or trimmed its first
       LLID; [1] BUSY: a pass is
       running
   * - 0x008C
     - DBA_PASSES
     - RO
     - 0
     - passes completed, wraps at 2^32
   * - 0x0090
     - DBA_RPT_DROP
     - RO
     - 0
     - REPORTs ignored because their LLID was not REGISTERED, wraps at 2^32
   * - 0x0094
     - STATS_CMD
     - WO
     - n/a
     - [7:0] link index; [8] SNAPSHOT: copy that LLID's counters to SNAP and
       zero them; [9] CLEAR_ALL: zero every per-LLID counter
   * - 0x0098
     - STATS_STATUS
     - RO
     - 0
     - [0] BUSY: a command is in progress; [15:8] link index of the last
       snapshot
   * - 0x00A0
     - LASER_ON_1G
     - RW
     - 32
     - [15:0] laser on time of 1G ONUs, TQ, at most 16,383
   * - 0x00A4
     - LASER_OFF_1G
     - RW
     - 32
     - [15:0] laser off time of 1G ONUs, TQ
   * - 0x00A8
     - SYNC_TIME_1G
     - RW
     - 54
     - [15:0] idle time of 1G ONUs before their first /S/, TQ, 4 to 16,383
   * - 0x0100 + 4n
     - COUNT[n]
     - RO
     - 0
     - port event counter ``n`` (table below), wraps at 2^32
   * - 0x0180
     - FEC_SYMBOLS
     - RO
     - 0
     - upstream symbols corrected
   * - 0x0184
     - US1G_CODE_ERR
     - RO
     - 0
     - invalid code-groups at 1.25 Gb/s, disparity errors included
   * - 0x0188
     - FEC1G_CW_CORR
     - RO
     - 0
     - 1G FEC codewords corrected
   * - 0x018C
     - FEC1G_SYMBOLS
     - RO
     - 0
     - 1G FEC symbols corrected
   * - 0x0190
     - FEC1G_CW_FAIL
     - RO
     - 0
     - 1G FEC codewords not correctable
   * - 0x0194
     - US1G_BUF_DROP
     - RO
     - 0
     - 1G frames dropped for a full frame buffer
   * - 0x0300 + 4k
     - SNAP[k]
     - RO
     - 0
     - counter ``k`` of the last snapshot (MIB counters below)
   * - 0x0200 + 4w
     - REGISTERED[w]
     - RO
     - 0
     - LLIDs 32w to 32w + 31 REGISTERED, one bit each
   * - 0x0220 + 4w
     - ACTIVE[w]
     - RO
     - 0
     - LLIDs REGISTERING or REGISTERED
   * - 0x1000 + 4n
     - LLID_CFG[n]
     - RW
     - 0
     - [31] admin enable, [30:16] maximum rate, [14:0] guaranteed rate, in
       128 bytes per allocation cycle (used by the allocator)
   * - 0x1400 + 4n
     - LLID_REPORT[n]
     - RO
     - 0
     - queued bytes of the latest REPORT
   * - 0x1800 + 4n
     - RTT[n]
     - RO
     - 0
     - [15:0] latest RTT, TQ, Lds included
   * - 0x1C00 + 4n
     - ONU_MAC_LO[n]
     - RO
     - 0
     - ONU MAC address bits [31:0]
   * - 0x2000 + 4n
     - ONU_MAC_HI[n]
     - RO
     - 0
     - [15:0] ONU MAC address bits [47:32]
   * - 0x2400 + 4n
     - LAST_SEEN[n]
     - RO
     - 0
     - [15:0] ``localTime[27:12]`` (units of 4,096 TQ) of the latest MPCPDU
       from a REGISTERED LLID. For a REGISTERING LLID it holds the deadline
       unit: the REGISTER_REQ's unit plus ``O / 4096`` plus 2 until
       the REGISTER_ACK window is placed, then the unit of the window end plus
       1,000 TQ (3,000 TQ for a 1G LLID). The LLID is deregistered at the
       first sweep in a later unit
   * - 0x2800 + 4n
     - LLID_STATE[n]
     - RO
     - 0
     - [1:0] 0 FREE, 1 REGISTERING, 2 REGISTERED, 3 QUARANTINE; [2] 1G:
       the LLID sends at 1.25 Gb/s; [3] FEC: registered with 1G FEC. Bits 2
       and 3 are set by the REGISTER_REQ that takes the LLID and read zero
       while it is FREE
   * - 0x4000 + 128n + 4k
     - MIB[n][k]
     - RO
     - 0
     - per-LLID counter ``k`` of link index ``n`` (MIB counters below)

Read data of a flop register is taken in the setup cycle, and a write takes
effect at the end of the completing cycle. ``o_pready``, ``o_pslverr`` and
``o_prdata`` are zero outside the completing cycle. LLID_CFG and LLID_REPORT
complete with 2 wait states and the other windows with at most 7. The bound
of 8 wait states also holds for an access that starts right after an
``i_presetn`` which cut a window access short. An LLID_CFG write whose setup
phase came before such a reset still takes effect. While
``i_rst_n`` is asserted every access completes with PSLVERR and writes are
ignored. A read of HGRANT or DEREG returns zero without PSLVERR. HGRANT and
DEREG take the whole word whatever PSTRB is. A BD_TOL write whose [3:0]
value after byte strobes is above 8 stores 8, and a SYNC_TIME write whose
[15:0] value is below 5 stores 5. The gap after each window keeps the
upstream decoder's spacing without this floor (Grant arithmetic). With it,
the ``2 WIN_TOL`` term of the gap keeps that spacing by itself. A DEREG is
taken within 4 cycles after the cycle in which its write completes, or in the
4th cycle after the sweep when written during it. A DEREG write set up
before the cycle in which the previous one is taken completes with PSLVERR
and is dropped. An event in the cycle of the W1C write of its bit leaves the
bit set, and FEC_FATAL cannot be cleared until ``i_rst_n``.

The gap ``G`` and the burst receiver use the receiver reset lead ``LEAD``
of the Grant arithmetic, and a read of ``RX_RESET_LEAD`` returns the stored
value. A receiver reset pulse that rises when it comes due ends at most 7
TQ later, because it rises within 3/5 TQ and lasts 32/5 TQ. The gap keeps
every pulse clear of the previous burst's hold, and the ``LEAD`` term of
the placement rule (Allocation) lets the burst receiver see every window
before its pulse comes due. No pulse is therefore held off or delayed, and
at every register setting each one ends no later than the earliest arrival
of its window's burst, ``WIN_TOL`` before the window start. It can end
exactly then, for example when ``LEAD`` is ``WIN_TOL + 7``. The reset value of
16 TQ is used as stored for a ``WIN_TOL`` of up to 9. A write that would
raise ``WIN_TOL`` or ``LEAD`` while the schedule is busy completes with
PSLVERR and has no effect (Grant arithmetic).

The 1G overheads are written like the 10G ones, and the [15:0] value after
byte strobes is clamped: a ``LASER_ON_1G`` or ``SYNC_TIME_1G`` write above
16,383 stores 16,383, and a ``SYNC_TIME_1G`` write below 4 stores 4. The
ceilings keep the 1G REGISTER_ACK grant inside the 16-bit length field, and
the floor leaves every 1G burst at least four idle ordered sets for comma
alignment ahead of its first /S/. ``LASER_OFF_1G`` takes any value, as
``LASER_OFF`` does. The reset values are typical of 1G burst-mode optics: a
laser that turns on and off within 512 ns (32 TQ), and 864 ns (54 TQ) of
sync time, which is 800 ns for the receiver to settle and recover the clock
and four idle ordered sets for comma alignment. A ``DISC_RATE`` write of 3
stores 2. Without the 1G path (``US1G_EN = 0``) ``DISC_RATE`` and
``FEC_1G`` read zero and ignore writes, so every LLID is a 10G one, the 1G
port counters read zero, and the 1G overhead registers hold what is written,
after the same clamps.

The host grant FIFO is 16 deep. A write to HGRANT when it is full is dropped
and sets HGRANT_OVERFLOW. A write to DEREG of an LLID that is not REGISTERING
or REGISTERED has no effect. A host write and a datapath update that meet on
one LLID_CFG word are applied in APB order. A read of LLID_REPORT may miss a
REPORT that arrived up to 2 cycles before its setup cycle, and the next read
returns it. No REPORT is lost.

Port counters
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - n
     - counter
     - counts
   * - 0
     - DS_UNREG_DROP
     - downstream frames dropped for an LLID not REGISTERED
   * - 1
     - DS_OVERSIZE
     - downstream frames ended early for passing 2,000 bytes
   * - 2
     - DS_CLIENT_ERR
     - downstream frames ended with an error for TUSER error
   * - 3
     - DS_UNDERRUN
     - downstream frames ended with an error for an underrun
   * - 4
     - DS_RESET_DISCARD
     - frames discarded after a reset up to the first TLAST
   * - 5
     - DS_FRAME
     - downstream client frames sent, errored ones included
   * - 6
     - DS_GATE_SENT
     - GATEs sent
   * - 7
     - DS_GATE_CANCEL
     - GATEs cancelled for lateness or for an LLID neither REGISTERING nor
       REGISTERED
   * - 8
     - DS_REG_SENT
     - REGISTERs sent
   * - 9
     - FEC_BUF_FATAL
     - FEC buffer overflows (at most one per reset)
   * - 10
     - BURST_OK
     - bursts accepted
   * - 11
     - BURST_MISSED
     - windows closed with no burst
   * - 12
     - BURST_UNEXPECTED
     - delimiters outside every window
   * - 13
     - BURST_CUT
     - bursts cut at their window end
   * - 14
     - BURST_DEREG
     - bursts discarded in the window of an inactive LLID
   * - 15
     - COLLISION
     - discovery collisions
   * - 16
     - FEC_CW_OK
     - codewords received without error
   * - 17
     - FEC_CW_CORR
     - codewords corrected
   * - 18
     - FEC_CW_FAIL
     - codewords not correctable, or dropped by the decoder for a codeword
       that followed too closely
   * - 19
     - US_FRAME
     - upstream client frames delivered
   * - 20
     - US_CRC8_DROP
     - frames dropped for a preamble CRC-8 error
   * - 21
     - US_LLID_DROP
     - frames dropped for an LLID that does not match the window
   * - 22
     - US_FCS_DROP
     - frames dropped for an FCS error
   * - 23
     - US_CODE_DROP
     - frames dropped for a block coding error or a cut burst (10G data
       blocks outside a frame are discarded and not counted)
   * - 24
     - US_FEC_MARKED
     - frames delivered or passed on marked by the FEC decoder
   * - 25
     - US_OVERFLOW_DROP
     - frames dropped under client backpressure
   * - 26
     - US_MPCP
     - MPCP frames passed to the control plane
   * - 27
     - US_MPCP_DROP
     - MPCP frames dropped (unknown opcode, decoder mark, full queue)
   * - 28
     - REG_DONE
     - LLIDs registered
   * - 29
     - DEREG
     - LLIDs deregistered
   * - 30
     - DENY
     - registrations denied for an empty free list
   * - 31
     - HGRANT_OVERFLOW
     - host grant writes dropped on a full FIFO

The 1G path has five port counters of its own besides these,
``US1G_CODE_ERR`` to ``US1G_BUF_DROP`` in the register map, for the events
that the 1.25 Gb/s upstream section defines. Like the counters above they
wrap at 2^32, are kept without ``bat_stats``, and are cleared by
``CTRL.CNT_CLEAR``, with an event in the clear cycle landing after the clear.

Per-LLID counters
~~~~~~~~~~~~~~~~~

With ``bat_stats`` built in (``STATS_EN = 1``), every event of the port
counters that belongs to one link is also counted for that link. A frame's
link is the link index of its LLID (TUSER downstream, the window's LLID
upstream). Broadcast downstream frames, unexpected bursts and discovery
windows belong to no link and are counted by the port counters only.
Counters wrap at 2^32, and the octet counters at 2^48 (more than 60 hours
at the line rate). Counters ``k`` of 26 to 31 read zero.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - k
     - counter
     - counts
   * - 0
     - DS_FRAMES
     - downstream client frames sent for the link, errored ones included
   * - 1
     - DS_OCTETS_LO
     - bits [31:0] of the bytes of those frames, DA to FCS
   * - 2
     - DS_OCTETS_HI
     - bits [47:32] of the same count in [15:0]
   * - 3
     - DS_UNREG_DROP
     - frames dropped because the link was not REGISTERED
   * - 4
     - DS_OVERSIZE
     - frames ended early for passing 2,000 bytes
   * - 5
     - DS_CLIENT_ERR
     - frames ended with an error for TUSER error
   * - 6
     - DS_UNDERRUN
     - frames ended with an error for an underrun
   * - 7
     - DS_RESET_DISCARD
     - frames discarded after a reset up to the first TLAST
   * - 8
     - US_FRAMES
     - upstream frames delivered to the client
   * - 9
     - US_OCTETS_LO
     - bits [31:0] of the bytes of those frames, DA to FCS
   * - 10
     - US_OCTETS_HI
     - bits [47:32] of the same count in [15:0]
   * - 11
     - US_CRC8_DROP
     - frames dropped for a preamble CRC-8 error
   * - 12
     - US_LLID_DROP
     - frames dropped because their LLID did not match the window
   * - 13
     - US_FCS_DROP
     - frames dropped for an FCS error
   * - 14
     - US_CODE_DROP
     - frames dropped for a block coding error or a cut burst
   * - 15
     - US_FEC_MARKED
     - frames delivered with TUSER error, or MPCP frames dropped, for a codeword the decoder could not correct
   * - 16
     - US_OVERFLOW_DROP
     - frames dropped under client backpressure
   * - 17
     - MPCP_REPORT
     - REPORTs passed to the control plane
   * - 18
     - MPCP_REG_REQ
     - REGISTER_REQs passed to the control plane
   * - 19
     - MPCP_REG_ACK
     - REGISTER_ACKs passed to the control plane
   * - 20
     - MPCP_DROP
     - MPCP frames dropped (unknown opcode, full queue)
   * - 21
     - GRANTS
     - unicast windows placed for the LLID, from any source
   * - 22
     - BURST_OK
     - bursts accepted in the LLID's windows
   * - 23
     - BURST_MISSED
     - windows of the LLID closed with no burst
   * - 24
     - BURST_CUT
     - bursts of the LLID cut at their window end
   * - 25
     - BURST_DEREG
     - bursts discarded because the LLID was not active

Every event is counted, whatever the traffic. An event is counted in the
cycle of its port counter event, with these exceptions:

- A downstream frame is counted in ``DS_FRAMES`` and ``DS_OCTETS`` exactly
  Lds + 2g cycles before its terminating block is at ``o_pma_tx_data``. The
  terminating block holds the frame's /T/, or is the error block of a frame
  ended with an error, and ``g`` is the number of parity groups (4 parity
  blocks each) sent after the frame's /S/ block and before its terminating
  block. This is the cycle in which the terminating block leaves the MAC,
  because blocks are deleted only between frames and every /S/ block has
  the latency Lds (Downstream codeword stream).
- A window is counted in ``GRANTS`` when it is placed.

Events in a cycle of ``i_rst_n`` or of the sweep are not counted.

A 1G LLID counts in the same counters. Its window and burst events come from
the window check and its delivered frames from the shared output, and each
is counted in the cycle of its port counter event. Its other frame, MPCP and
drop events come from the 1G path and are counted 0 to 16 cycles after their
port counter event. Coding drops of one LLID that come within that time can
be counted together. The five 1G port counters belong to no link. The octet
counters count bytes from DA to FCS at both rates, never line bytes.

The octet counters count bytes from DA to FCS: a padded frame counts its
padded length, and a downstream frame ended with an error block counts the
whole 16-byte beats sent before that block and no FCS. ``DS_RESET_DISCARD``
belongs to the link in TUSER of the first discarded beat, and an error
inside a downstream frame to the link of its first beat, each to no link when
that beat has the broadcast bit set. A frame delivered
with TUSER error counts in ``US_FRAMES`` and ``US_FEC_MARKED``. An MPCP
frame with a decoder mark counts in ``US_FEC_MARKED`` and not in
``MPCP_DROP``.

A read of ``MIB`` returns a count that includes every event counted up to
16 cycles before its setup cycle and none counted after it. The two words of
an octet counter are read separately, so a carry between the reads shows; a
snapshot gives all 48 bits at once.

``STATS_CMD`` with SNAPSHOT copies the 26 counters of one link to ``SNAP``
and zeroes them, so an event of that link is counted either in the snapshot
or in the counter afterwards, never in both or neither. ``SNAP`` holds the
snapshot once ``STATS_STATUS.BUSY`` is clear, at most 14 cycles after the
write completes, and reads partial values before that. ``STATS_STATUS``
names the link from the cycle after the write. CLEAR_ALL zeroes every
link's counters over 256 cycles, link ``n`` in cycle ``w + 2 + n`` where
``w`` is the cycle in which the write completes, and BUSY is set from
cycle ``w + 1`` to ``w + 257``. An event of link ``n`` counted in cycle
``w + n`` or later lands after the clear, one counted in cycle ``w + n - 8``
or earlier is cleared, and one between may land on either side. With both
bits set only CLEAR_ALL runs, and with neither the write has no effect.
``STATS_CMD`` takes the whole word whatever PSTRB is, and a read of it
returns zero. A command written while ``STATS_STATUS.BUSY`` is set, or during the
sweep, completes with PSLVERR and is dropped. ``CTRL.CNT_CLEAR`` clears the port counters
only. Without ``bat_stats`` the ``MIB``, ``SNAP``, ``STATS_CMD`` and
``STATS_STATUS`` addresses read zero with no wait state, and a write to
``STATS_CMD`` completes with PSLVERR.

Without the allocator, ``DBA_CYCLE`` and ``DBA_POLL`` hold what is written,
``DBA_CYCLE`` after its clamp, and ``DBA_STATUS``, ``DBA_PASSES`` and
``DBA_RPT_DROP`` read zero.

Numbers
-------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - quantity
     - value
   * - clock, blocks per cycle
     - 78.125 MHz, 2
   * - TQ
     - 16 ns = 1.25 cycles = 2.5 blocks = 165 line bits
   * - Lds, /S/ block at the MAC output to ``o_pma_tx_data``
     - 10 cycles, 8 TQ
   * - downstream FEC buffer
     - 64 blocks, high-water mark at most 48
   * - upstream decoder latency
     - fixed, under 80 cycles (the measured figure is printed by the tests)
   * - upstream 10G frame latency, from the cycle whose ``i_pma_rx_data``
       holds the last bit of the frame's /T/ block to its first beat, with
       no earlier frame waiting and TREADY high
     - 73 to 76 cycles over every bit alignment of the burst (traces of
       ``top_traffic``, ``top_scale_128`` and ``dba_rates`` saw 73 to 75,
       and the tests do not print it)
   * - maximum fiber round trip (20 km)
     - 12,500 TQ, so at most 12,509 TQ of RTT with Lds
   * - RTT field
     - 16 bits, TQ
   * - arrival tolerance default
     - 2 TQ
   * - frame sizes with FCS
     - 64 to 2,000 bytes
   * - downstream average gap
     - 12 bytes, 9 to 15
   * - REPORT footprint
     - 84 bytes (64 + preamble + gap)
   * - REPORT line bytes at 1.25 Gb/s, ``R1``
     - 84 without FEC, 102 with it
   * - REGISTER_ACK grant at the reset values
     - 100 TQ at 10G, 170 TQ at 1G, 188 TQ at 1G with FEC
   * - discovery grant at the reset values
     - 200 TQ at both rates
   * - missing REGISTER_ACK, earliest deregistration after the window end
     - 1,000 TQ at 10G, 3,000 TQ at 1G
   * - FIFO depths
     - GATE 4, REGISTER 4, MPCP message 8, report 8, host grant 16,
       expected arrivals 512, upstream output 256 beats, allocator REPORTs 8
   * - allocation pass, boundary to last request offered
     - at most 4,096 cycles (52 us)
   * - earliest arrival used by the allocator, ``H0``
     - ``max(GATE_LEAD + 200 + 12509, LEAD + 6) + 3277`` TQ
   * - PREADY wait bound on a RAM window
     - 8 cycles
   * - sweep after ``i_rst_n``
     - 256 cycles
   * - 1.25 Gb/s line
     - 16 UI a cycle, 4 UI a fifth, 20 UI (two code-groups) a TQ, 8
       code-groups in 5 cycles
   * - 1G frame on the line with the shortest gap, ``L`` bytes with FCS
     - plain ``20 + L + (L mod 2)`` code-groups, FEC
       ``22 + L + 16 ceil((L + 7) / 239) + (L mod 2)``; 84 and 102 for 64
       bytes, 2,020 and 2,166 for 2,000 bytes
   * - 1G FEC
     - RS(255,239), up to 8 symbol errors corrected
   * - 1G frame delimiting
     - plain and FEC starts within 3 bit errors of their 50-UI patterns, end
       of data within 1 bit error of /T/ /R/, orphan run after 16 data
       code-groups in a row
   * - 1G comma lock
     - third K28.5 20 UI apart; lost at the fourth strike
   * - 1G receiver reset hold and pulse rule
     - from the 11th cycle after the first start's first UI
   * - 1G per-LLID count after its port count
     - 0 to 16 cycles
   * - 1G frame outcome after its last code-group
     - at most 1,100 cycles
   * - 1G buffers
     - frame buffer 4,096 bytes, 32 frames, 8 codewords waiting; output 256
       beats
   * - port timing budget
     - 30% of the period (3.84 ns) outside the block on every input and
       output, 10% on the two resets; minimum input delay 0.64 ns, minimum
       output delay -0.1 ns
