Batna-OLT test plan
===================

The block is verified at two levels. The top-level testbench (``bat_tb``)
drives ``bat_olt`` through its ports with the C reference model over DPI: the
model decodes the downstream line, runs up to 128 ONUs with one or two LLIDs
each behind a fiber model, and builds and checks every frame with its own
FCS. The downstream MAC and PCS pair, the upstream decoder and the burst
receiver have testbenches of their own, because their corner cases are hard
to place from the ports of the whole block. The remaining units have smaller
self-checking benches that reach their limits directly.

The burst receiver testbench reads its line, window list and expected outcome
from one generator (``dv/scripts/gen_us_sync.py``), which models the unit from
the interface specification. Each block is checked with its kind, its flags
and the cycle and slot it leaves in, and each receiver reset pulse to the
cycle.

Every test is one line of the test list (``dv/tests/tests.txt``) and runs on
fixed seeds with assertions on. ``make test`` runs the list under the
simulator. Thirty-two top-level and allocator tests of 10 s or more a run
list further seeds as ``more=``, which ``make test-more`` adds and CI leaves
out to keep its two-core time, and which a single test run with ``--only``
and the mutant runs always include. ``make coverage`` runs the tests of the coverage list under Verilator
(Coverage), which measures line and branch coverage and counts the cover
points below. A test that is known to fail stays in the list and is named in
``dv/tests/known_fail.txt`` with its reason.

Tests
-----

Review findings are those of the design review note (Design review). A dash
means that the test is not the main cover for any finding.

.. list-table::
   :header-rows: 1
   :widths: 20 48 22 10

   * - test
     - what it checks
     - requirement target or corner case
     - finding
   * - ``model_selftest``
     - The reference model against committed and generated cases: line
       coding, scrambler, RS codec from galois, MAC Control arithmetic, and
       the allocation arithmetic and passes against hand-computed cases.
       The RS(255,239) encoder and decoder are compared with galois block by
       block (437 blocks a seed, with 1 to 12 errors, shortened blocks and
       errors only in parity), and 8b/10b with the code's own properties
       (disparity, run length, commas, every value in both columns).
     - expected values come from an independent implementation
     - \-
   * - ``top_ds_bcast``
     - Broadcast client frames from scapy and random ones, padding, the
       first frame after reset discarded, unicast frames to an LLID that is
       not registered dropped.
     - every client frame leaves once and in order, or is counted
     - S6
   * - ``full_ds_bcast``
     - As ``top_ds_bcast`` on the full build, with the allocator, the counters
       and the 1.25 Gb/s path built in.
     - every client frame leaves once and in order, or is counted
     - \-
   * - ``top_ds_errors``
     - TUSER error, two oversize frames, an underrun, each ended with an
       error block and counted, with good frames around them.
     - frames counted with a reason
     - \-
   * - ``top_ds_throughput``
     - 2,000 back-to-back random frames of 64 to 2,000 bytes against the
       model's exact bound. Checks that at least one frame ends exactly on a
       codeword boundary and one a byte past it.
     - throughput at least 99.9% of the bound, codeword boundary corner case
     - R1
   * - ``top_ds_rst_midframe``
     - ``i_rst_n`` inside a long broadcast frame. The cut frame never
       arrives, the frames behind it do, one reset discard is counted.
     - reset in mid-traffic
     - S6
   * - ``top_register``
     - Discovery and registration of 8 ONUs from 0 to 20 km, ONU MAC
       windows, LLID state, RTT against the fiber.
     - ranging within 1 TQ
     - R3
   * - ``full_register``
     - As ``top_register`` on the full build, with the allocator, the counters
       and the 1.25 Gb/s path built in.
     - ranging within 1 TQ
     - \-
   * - ``top_timestamp``
     - As ``top_register``, with each ONU clock checked against
       ``localTime`` less Lds and its fiber.
     - timestamp exactness
     - R3
   * - ``top_traffic``
     - Client traffic both ways on 4 ONUs with two LLIDs each under host
       grants, then a long idle stretch and traffic again.
     - per-LLID order, arrivals in their windows without overlap
     - \-
   * - ``full_traffic``
     - As ``top_traffic`` on the full build, with the allocator, the counters
       and the 1.25 Gb/s path built in.
     - every client frame leaves once and in order, or is counted
     - \-
   * - ``top_us_backpressure``
     - Upstream client holding TREADY low for long stretches. Whole frames
       are dropped and counted, never truncated.
     - frames counted with a reason
     - \-
   * - ``top_rst_datapath``
     - ``i_rst_n`` inside a downstream frame with ONUs registered. APB
       access in the first cycle after the reset, PSLVERR on a RAM window
       in the sweep, discovery held for the ONU timeout, no LLID with two
       owners, re-registration.
     - reset alone, in mid-traffic, first-cycle access
     - R7
   * - ``full_rst_datapath``
     - As ``top_rst_datapath`` on the full build, with the allocator, the
       counters and the 1.25 Gb/s path built in.
     - reset in mid-traffic
     - \-
   * - ``top_rst_apb``
     - ``i_presetn`` in mid-traffic with non-default configuration. Traffic
       continues, configuration survives, access in the first cycle after.
     - reset alone, in mid-traffic, first-cycle access
     - R8
   * - ``full_rst_apb``
     - As ``top_rst_apb`` on the full build, with the allocator, the counters
       and the 1.25 Gb/s path built in.
     - reset in mid-traffic
     - \-
   * - ``top_random_init``
     - Registration of 2 ONUs from random initial state of every flop.
     - nothing relies on initial values
     - \-
   * - ``full_reset_x``
     - The full build started from X with idle inputs and one edge of both
       resets, then ``i_rst_n`` alone and ``i_presetn`` alone, each followed
       by an ID read in the first cycle and a RAM window read. Every control
       output and the transmit blocks must be known at every edge from the
       first reset edge on. ``o_ds_tready`` and the laser enable are low from
       a datapath reset edge through the sweep, ``o_us_tvalid``, the receiver
       reset and ``o_irq`` stay low, and the APB outputs are zero outside the
       completing cycle. Verilator has no X, so there only the values are
       checked. The gate-level run repeats the test on the netlist.
     - control state is reset, reset alone, first-cycle access
     - \-
   * - ``top_dereg_inflight``
     - DEREG of three LLIDs with a grant just written, with the GATE on the
       line and with the burst on the fiber. Each grant ends cancelled,
       missed or discarded, no frame is delivered, no quarantined LLID is
       handed out.
     - deregistering an LLID whose grant is in flight
     - R7
   * - ``top_rtt_drift``
     - Fiber drift of 4 TQ round trip during traffic. RTT follows from the
       REPORTs and no LLID times out.
     - ranging within 1 TQ
     - S2
   * - ``top_scale_128``
     - 128 ONUs registered through discovery collisions, then traffic from
       every link.
     - 128 ONUs, ranging within 1 TQ
     - \-
   * - ``top_collision``
     - Two ONUs at the same distance answer one discovery window, so their
       bursts overlap and the OLT sees signal detect without a delimiter.
       Later windows separate them and both register.
     - discovery collisions counted
     - \-
   * - ``top_collision_in_burst``
     - As ``top_collision`` with the bursts 14,300 line bits apart, so the
       second delimiter arrives inside the first burst and cuts it.
     - discovery collisions counted
     - \-
   * - ``top_deny``
     - 128 ONUs with two links each take all 256 LLIDs, then a 129th ONU
       asks and gets a REGISTER with the deny flag.
     - REGISTER deny
     - \-
   * - ``top_lost_dereg``
     - A DEREG right behind a GATE whose deregister REGISTER is lost on the
       fiber. The LLID stays in quarantine until the ONU has let it go.
     - deregistering an LLID whose grant is in flight
     - R7
   * - ``top_apb_windows``
     - Every RAM window read under traffic and checked, the PREADY wait
       bound, and a window access cut by ``i_presetn``.
     - PREADY bound on every RAM window
     - R6
   * - ``full_apb_windows``
     - As ``top_apb_windows`` on the full build, with the allocator, the
       counters and the 1.25 Gb/s path built in.
     - \-
     - \-
   * - ``top_apb_cut``
     - ``i_presetn`` cuts an access to each RAM window short, in the first or
       second cycle of its access phase and for one or two cycles, under
       traffic. A read of each window starts in the first cycle after the
       reset, keeps the PREADY bound and returns a checked value. A cut
       LLID_CFG write still takes effect.
     - PREADY bound after ``i_presetn``
     - R6
   * - ``full_apb_cut``
     - As ``top_apb_cut`` on the full build, with the allocator, the counters
       and the 1.25 Gb/s path built in.
     - \-
     - \-
   * - ``top_wrap``
     - ``localTime`` started 200,000 TQ before the 2^32 wrap. A discovery
       window spans the wrap, a REGISTER_REQ sent before it arrives after
       it, and REPORTs are timed across it.
     - ``localTime`` wrapping during a grant and during an RTT computation
     - \-
   * - ``top_idle_schedule``
     - ``localTime`` moved to 40 s with nothing placed, then discovery is
       enabled. The first window is placed from the request, not from a
       stale schedule pointer.
     - \-
     - S5
   * - ``top_disc_en_toggle``
     - ``ONU_TIMEOUT`` 200 and ``DISC_PERIOD`` 40,000 written during the
       reset hold, with ``DISC_EN`` set, and no ONU. Each request time is
       read back from its discovery GATE as the start less ``GATE_LEAD``
       and 200 TQ, which is exact on an idle schedule, and the GATE's
       timestamp must lie between that time and 200 TQ after it. The first
       request comes within 16 TQ of the end of the hold (6,804 TQ, the
       sweep ending at 204 TQ), and the next one DISC_PERIOD later. Then
       ``DISC_EN`` is cleared 5 cycles after a GATE and set 10 cycles
       later, and the next request must still come DISC_PERIOD after the
       last one (8 TQ early to 16 TQ late). With ``DISC_EN`` clear for
       DISC_PERIOD plus 5,000 TQ no GATE is sent, and once it is set the
       request comes within 16 TQ. Last, ``WIN_TOL`` is raised from 2 to 40
       as the interface prescribes in service (``DISC_EN`` cleared,
       ``STATUS.SCHED_BUSY`` read until clear, raise, ``DISC_EN`` set), and
       the next request again keeps DISC_PERIOD.
     - \-
     - \-
   * - ``full_disc_en_toggle``
     - As ``top_disc_en_toggle`` on the full build.
     - \-
     - \-
   * - ``top_disc_hold_max``
     - ``ONU_TIMEOUT`` is written in the sweep as 0xFFFF_E73A
       (2^32 - 6,342), 0xFFFF_FFFF and 2^27 - 2^14 + 1, and ``DISC_PERIOD``
       (13,000) and ``DISC_EN`` after it. At each value the hold lasts
       134,207,744 TQ, so ``DISC_HOLD`` must read set in every ``STATUS``
       read of a 100,000-cycle run, with no discovery GATE on the line.
       ``localTime`` then jumps to 3,000 TQ before the hold end, and the
       end and first window are checked as in ``top_disc_hold_end``.
     - hold after ``i_rst_n`` at the largest ``ONU_TIMEOUT`` values
     - \-
   * - ``top_disc_hold_end``
     - ``ONU_TIMEOUT`` of 20,000 TQ is written in the sweep, so the hold
       ends 26,400 TQ after it. In a second run it is lowered to 5,000 TQ
       at 8,000 TQ after the sweep and the hold ends at 11,400 TQ. In a
       third it is lowered to 1,000 TQ at 12,000 TQ, past the new end, and
       the hold ends when the write completes. ``STATUS`` is read back to
       back. ``DISC_HOLD`` must clear no more than 2 TQ before the end and
       no more than 4 TQ after it, and the first discovery window must
       start ``GATE_LEAD`` plus 200 TQ after the end, with 45 TQ allowed
       for the request to reach placement.
     - exact end of the hold, ``ONU_TIMEOUT`` written during it
     - \-
   * - ``top_disc_period_max``
     - ``DISC_PERIOD`` of 2^31 - 1, 2^31, 2^31 + 1, 0xC000_0000 and
       0xFFFF_FFFF. Each is run once with discovery opened by the hold end
       near ``localTime`` zero and once opened at 0xC000_0000, where the
       next window lies past the wrap. No second window may follow the
       first in 40,000 cycles. ``localTime`` then jumps to 4,000 TQ before
       the second window, which must start ``DISC_PERIOD`` after the first,
       up to 2 TQ early or 45 TQ late.
     - one discovery window every ``DISC_PERIOD`` at every 32-bit value
     - \-
   * - ``top_timeout_limits``
     - Six ONUs registered, and one LLID left silent for each
       ``ONU_TIMEOUT`` of 2^27 - 2^14 - 1, 2^27 - 2^14, 2^27 - 2^14 + 1,
       2^31 and 2^32 - 1 while the host polls the others. ``localTime`` is
       moved over the 2.1 s waits. Each silent LLID is deregistered in the
       first last-seen unit more than ``O / 4096 + 1`` units past its
       ``LAST_SEEN`` and within ``O`` + 13,200 TQ of its last REPORT, and
       leaves quarantine in unit ``((t + O + 6400) >> 12) + 1``, with
       ``O = min(ONU_TIMEOUT, 2^27 - 2^14)``. No polled LLID is
       deregistered.
     - \-
     - \-
   * - ``top_min_overhead``
     - ``LASER_ON``, ``LASER_OFF`` and ``GUARD`` at 0, ``SYNC_TIME`` at its
       floor of 5, ``WIN_TOL`` at 2 and then at 255, and ``RX_RESET_LEAD``
       at its least, ``WIN_TOL + 7``. Four ONUs send bursts of one shortened
       codeword in host grants written back to back, every delimiter exactly
       ``WIN_TOL`` early, every one exactly ``WIN_TOL`` late, late and early
       in turn, and the same with every other burst 82 data blocks long
       (three full codewords and one of a single block, design review G7).
       Each window follows the one before by the gap ``G``
       (exactly, where the placement rule leaves no other choice), no bursts
       overlap, every codeword is decoded and every frame delivered.
       Read-back of the six registers of the gap with byte strobes.
     - smallest burst overheads, landing within the tolerance
     - G2
   * - ``top_late_ebd``
     - An ONU sends past its grant so that its end delimiter ends 0, 1, 65,
       66, 131 and 132 line bits past the limit, its delimiter within
       ``WIN_TOL``, with last codewords of 1 to 27 blocks. Per burst the cut
       count, the FEC counts, the frames at the client with their TUSER error
       and the drop counts.
     - end delimiter at the limit and one bit past it
     - \-
   * - ``top_lost_ebd``
     - Bursts without their end delimiter, the limit 0, 1, 2, 3 and 10 blocks
       past the fourth parity block and in a window of 65,535 TQ, last
       codewords of 1, 26, 20 to 25 (alone) and 27 blocks, with none or up to
       16 symbol errors in the last codeword. The last codeword is decoded
       with the symbol count, the burst counts as cut and every frame is
       delivered once.
     - shortened last codeword found without its end delimiter
     - \-
   * - ``top_ebd_tolerance``
     - Two ONUs, each case a pair of host grants written back to back. The
       first burst's end delimiter carries exactly the threshold's bit
       errors or one more, after a full last codeword (position 0, one or
       two codewords) and after a shortened one (position 5 to 30), at
       ``BD_TOL`` 8, 2, 3 and 4, sometimes with one error in the
       delimiter's sync header. Further cases hit the parity headers in one
       bit (threshold unchanged) or two (threshold ``min(BD_TOL, 2)``). At
       the threshold the burst ends normally. One past it, the burst counts
       as cut, a shortened last codeword is ended by its parity headers and
       decoded whole, and a full one is kept by its position. Every frame of
       the pair arrives once and unmarked, and the second burst, landing
       ``WIN_TOL`` early in the next window, is decoded clean.
     - a delimiter with the tolerated bit errors, and one with one more
     - \-
   * - ``top_rx_lead``
     - ``LASER_ON``, ``LASER_OFF`` and ``GUARD`` at 0 and ``SYNC_TIME`` at
       5, so that the lead term sets the gap. ``WIN_TOL`` 2 with
       ``RX_RESET_LEAD`` 0, 8 and 9, and ``WIN_TOL`` 20 with 16. Each
       setting reads back as written, and 12 bursts of four ONUs land
       ``WIN_TOL`` late and early in turn. Every receiver reset pulse rises
       in the cycle that the rule gives with the lead in use, lasts 8
       cycles and ends no later than the earliest arrival of its window's
       burst, and each window follows the one before by ``G`` with that
       lead.
     - receiver reset lead in use, ``max(RX_RESET_LEAD, WIN_TOL + 7)``
     - \-
   * - ``top_sched_busy``
     - Two exact ONUs, window sources stopped. A host grant is written and
       ``STATUS.SCHED_BUSY`` reads one, raises of ``WIN_TOL`` to 40 and
       ``RX_RESET_LEAD`` to 100 complete with PSLVERR and read back
       unchanged, and equal and lower writes are taken. Once the status
       reads zero, ``WIN_TOL`` 40 is taken and six host grants follow with
       bursts landing ``WIN_TOL`` late and early in turn, each window by the
       new gap and each pulse rising when the new lead makes it due.
     - a raise refused with a window listed, and taken on an idle schedule
     - T7, T8, T10
   * - ``top_lead_floor``
     - ``GATE_LEAD`` 0 and ``WIN_TOL`` 255 with ``RX_RESET_LEAD`` 0 and
       300 (``LEAD`` 262 and 300). A host grant for an ONU at 0 m (RTT 8 TQ)
       and a discovery window, each on an idle schedule, are placed
       ``LEAD + 6`` after ``now`` (within 3 TQ of the HGRANT write for the
       unicast window, and at most ``LEAD + 6`` after the GATE's timestamp
       for discovery). Each pulse rises in the cycle its window start less
       ``LEAD`` gives and ends no later than the earliest arrival.
     - the lead term of the placement rule sets the window start
     - T11, T13
   * - ``top_short_window``
     - One exact ONU with the reset values. A host GATE of two grants, the
       first of 50, 1 or 81 TQ (below ``LASER_ON + SYNC_TIME``, 82 TQ) and
       the second of 2,000 TQ. The second window follows the first's end by
       ``G``, both pulses rise when due and end no later than their
       earliest arrivals, the short window is counted missed and the long
       one's burst is received clean.
     - a unicast window shorter than its burst overhead
     - T12
   * - ``full_1g_ack``
     - Full build. Registrations at both rates: 10G at the reset values and
       with ``SYNC_TIME`` 200 and ``ACK_LEN`` 100, 1G with and without
       ``FEC_1G`` at the reset values and with ``LASER_ON_1G`` and
       ``SYNC_TIME_1G`` at 16,383. Each ACK grant has the length of the
       interface specification (Grant arithmetic) and each registration
       completes in one discovery cycle. A 1G REGISTER_ACK window follows,
       at the least gap, a 1G window ending in a 2,000-byte FEC frame and
       minimum frames, and its LLID still registers.
     - \-
     - M3, C2, C3
   * - ``full_1g_disc``
     - Full build. ``DISC_RATE`` 0, 1 and 2, and writes between windows,
       with 10G and 1G ONUs waiting. The rate of each discovery window, flag
       bit 4 and the sync time field of each GATE, the fields and FEC byte
       of each REGISTER, the ``LLID_STATE`` bits, every ONU registering only
       in windows of its own rate, and a deny at each rate with the free
       list empty. At the reset values the GATEs and REGISTERs are byte for
       byte those of release 1.0. With ``DISC_LEN`` 200 and the largest
       overheads of each rate (``SYNC_TIME`` 65,535, ``LASER_ON_1G`` and
       ``SYNC_TIME_1G`` 16,383), each discovery GATE carries the grant of
       the interface specification (Grant arithmetic) and ONUs of both
       rates register, 1G ones with and without FEC.
     - \-
     - C5, M12
   * - ``full_1g_disc_deny``
     - Full build. 127 10G ONUs and one 1G ONU, two links each, take all 256
       LLIDs, then one more ONU of each rate waits. Each late ONU receives at
       least one deny and holds no LLID, ``DENY`` equals the REGISTERs with the
       deny flag seen on the line, ``REG_DONE`` is 256 with no ``DEREG``, the
       1G ONU's ``LLID_STATE`` carries the 1G bit, and every rate switch has
       its receiver reset pulse.
     - deny with no free LLID, at both rates
     - \-
   * - ``full_1g_gap``
     - Full build. 10G and 1G windows, unicast and discovery, in both
       orders and in random mixes at the least gap, with bursts landing
       ``WIN_TOL`` late and early, at the reset values and at settings
       where each term of ``G`` and ``G1`` is the largest. 1G bursts keep
       signal detect high through their laser-off time and past their limit.
       No two arrivals overlap, every receiver reset pulse and rate change
       rises after the previous burst's hold and ends before the next
       window's earliest arrival, and every 10G codeword is decoded.
     - upstream arrivals never overlap, at both rates
     - C4
   * - ``full_1g_gap_max``
     - ``full_1g_gap`` with ``LASER_ON_1G`` and ``SYNC_TIME_1G`` at 16,383,
       ``LASER_OFF_1G`` at 600 and ``WIN_TOL`` at 255, so that ``G1`` differs
       from ``G`` and each term is at its largest. The same checks.
     - upstream arrivals never overlap, at both rates
     - C4
   * - ``full_overhead_limits``
     - Discovery GATEs with ``LASER_ON``, ``SYNC_TIME``, ``LASER_OFF``,
       ``GUARD``, ``GATE_LEAD`` and ``RX_RESET_LEAD`` at 65,535 and
       ``WIN_TOL`` at 255. The grant is taken as 65,535 TQ, each GATE starts
       at least ``GATE_LEAD`` after its timestamp, and each window follows
       the one before by at least ``G`` (131,070 TQ). Then windows of both
       rates in turn with the 1G overheads written as 65,535 (read back as
       16,383, 16,383 and 65,535), 1G grants of 32,817 TQ and gaps of
       131,070 TQ after windows of either rate.
     - \-
     - \-
   * - ``full_grant_limits``
     - Two ONUs register through discovery and REGISTER_ACK grants of 65,535
       TQ (``DISC_LEN`` and ``ACK_LEN`` at 65,535), with ``GATE_LEAD`` and
       ``RX_RESET_LEAD`` at 65,535 and ``WIN_TOL`` at 255, then send 120
       frames in four host grants of 65,535 TQ. Every burst is received, no
       GATE is late or cancelled, and the windows are at least ``G``
       (65,797 TQ) apart.
     - \-
     - \-
   * - ``full_1g_dereg``
     - Full build, four 1G ONUs. Three 1G LLIDs are deregistered by the host
       behind their host grant, with the GATE on the line and with the burst on
       the fiber. Each goes to QUARANTINE with the 1G bit and gets its
       deregister REGISTER, the three grants count three of ``GATE_CANCEL``,
       ``BURST_MISSED`` and ``BURST_DEREG`` together, the burst on the fiber
       counts ``BURST_DEREG`` and not ``BURST_MISSED`` on its link, and no
       frame of theirs is delivered. The fourth ONU, no longer polled, is
       deregistered between ``ONU_TIMEOUT`` and ``ONU_TIMEOUT`` plus a 4,096-TQ
       unit and 13,200 TQ after the start of its ``LAST_SEEN`` unit, and all
       register again, none on an LLID in quarantine.
     - deregistration with a grant in flight, at 1G
     - \-
   * - ``full_1g_wrap``
     - Full build. ``localTime`` starts 200,000 TQ before the 2^32 wrap. Two 1G
       ONUs register and send, and a third registers in a discovery window
       opened across the wrap. At least one grant or window spans the wrap and
       at least two 1G bursts are timed across it. RTT within 1 TQ of the
       fiber, three registrations and no ``DEREG``, every frame delivered, and
       every rate switch with its pulse.
     - localTime wrap at 1G
     - \-
   * - ``full_1g_mixed_dba``
     - Full build with the allocator on. 32 10G and 32 1G ONUs, every LLID with
       a backlog of 40 frames, over 8 allocation cycles. Every backlogged ONU
       of each rate carries payload, the allocator drops no REPORT, no 1G grant
       but an ACK is below ``T1(0)`` of the bench's grant arithmetic, every
       frame arrives in order, no two arrivals overlap, and more than 16 rate
       switches each have their receiver reset pulse. The grants are not
       compared with the allocation model.
     - upstream arrivals never overlap, at both rates
     - \-
   * - ``top_1g_register``
     - Full build. The reset values of ``LASER_ON_1G``, ``LASER_OFF_1G``,
       ``SYNC_TIME_1G`` and the ``CTRL`` rate bits, then a 1G ONU at 3 km
       without FEC and one at 17 km with FEC, each registering with one
       REGISTER_REQ. ``LLID_STATE`` and the FEC the ONU was told, every 1G
       discovery GATE's flag bit 4, sync time and length, and every
       REGISTER_ACK grant, against the interface specification (Grant
       arithmetic) computed in the bench. RTT within 1 TQ of the fiber and the
       ONU clocks within 0.81 TQ of each other.
     - 1G registration in one discovery cycle
     - M3
   * - ``top_1g_register_max``
     - ``top_1g_register`` with ``LASER_ON_1G`` and ``SYNC_TIME_1G`` at 16,383
       and ``LASER_OFF_1G`` at 200. The same checks.
     - 1G registration in one discovery cycle
     - M3
   * - ``top_1g_traffic``
     - Full build. Two 1G ONUs with two links each from 0.5 to 19.5 km and a
       third with FEC, then 15 random frames of 60 to 1,996 bytes a link
       upstream and 200 downstream. The scoreboard matches every frame with the
       one the ONU model sent, ``US_FRAME`` equals the frames delivered, every
       fault counter of the port and of the 1G path stays zero, and
       ``LLID_STATE`` shows the rate and FEC of each link.
     - every client frame leaves once and in order, or is counted
     - \-
   * - ``top_1g_ranging``
     - Full build. Nine 1G ONUs from 0 to 20 km whose round trips step one line
       bit apart, so they fall on each line bit of a UI. Each RTT within 1 TQ
       of its fiber round trip plus Lds and equal to the value that the bench
       takes from the arrival of the LLID's last REPORT, and the ONU clocks
       within 0.81 TQ of each other.
     - ranging within 1 TQ at 1G
     - \-
   * - ``top_1g_alternate``
     - Full build. A 10G and a 1G ONU at one distance, with laser-off times of
       32 and 60 TQ so that ``G`` and ``G1`` differ, and 12 pairs of host
       grants written back to back in both orders. From the logged grants and
       the RTT registers, each window that follows one of the other rate starts
       at least the gap of the first one's rate after its end, with one pair in
       each order exactly at it. Every frame delivered and 24 ``BURST_OK``.
     - the least gap between windows of different rates
     - \-
   * - ``top_1g_context``
     - Full build. Two 1G windows of different LLIDs at the least gap, the
       first ending in a 2,000-byte FEC frame and its REPORT, the second a
       discovery window. Every frame is delivered under its own LLID, and
       the REPORT's RTT is taken from its own start.
     - ranging within 1 TQ at 1G
     - M2, M15
   * - ``top_1g_fec_min``
     - Full build. One 1G ONU with FEC fills two back-to-back host grants of
       65,535 TQ, up to three times, with 2,560 frames of 64 bytes. Every frame
       delivered, none cut or missed, every fault counter zero, and none
       reaching the client later than 1,230 cycles after its last code-group.
     - FEC at the full 1G line rate
     - M1
   * - ``top_1g_fec_mix``
     - As ``top_1g_fec_min`` with every 40th frame of 2,000 bytes.
     - FEC at the full 1G line rate
     - M1
   * - ``top_1g_line_errors``
     - Full build, a plain and an FEC 1G ONU. Three rounds of every fault the
       fiber model makes (code violation, disparity error, CRC-8, FCS, FEC
       symbols and failed codewords, K28.5 in a plain frame), with every port
       and 1G counter equal to the faults made. FEC bursts at a bit error ratio
       of 10^-4 with every frame delivered and no codeword failed. First starts
       40 line bits inside and outside ``WIN_TOL``, early and late, taken with
       a new RTT or discarded with the RTT kept, and bursts 600 TQ past their
       grant cut at the limit and counted.
     - frames counted with a reason
     - M6
   * - ``top_1g_discovery``
     - Full build. One 1G ONU at 6 km, then two at 2 and 14 km in the same
       discovery windows, whose bursts never meet: no collision, no unexpected
       burst, and three registrations with one REGISTER_REQ each. Then two ONUs
       with FEC on one fiber length that answer at the start of each window, so
       that their bursts overlap exactly and never lock: ``COLLISION`` equals
       the windows in which the fiber model saw the bursts overlap (at least
       two), and neither registers.
     - \-
     - M4, M17
   * - ``top_1g_switch_errors``
     - Full build, a 10G and a 1G ONU. Six rounds of a 10G burst of twelve
       frames, eight of them under 64 bytes, and a 1G burst granted right after
       it with six frames, three under 64 bytes, one with a code violation and
       one with a K28.5. ``US_CODE_DROP`` of the 10G link equals the short
       frames sent, that of the 1G link the frames the fiber model dropped, the
       port's the sum of both links, and ``US1G_CODE_ERR`` the errors made.
       Only the totals after the run are compared, not the cycle of each count.
     - every client frame leaves once, or is counted with a reason
     - M8, M10, M13
   * - ``top_1g_backpressure``
     - Full build. One 10G and two 1G ONUs with FEC send 40 frames a link while
       the client takes a beat in four cycles and is held stalled 12 times for
       2,000 to 8,000 cycles. Some frames are dropped, the frames missing at
       the client equal ``US_OVERFLOW_DROP``, and ``US_FRAME`` equals the
       frames delivered.
     - every client frame leaves once and in order, or is counted
     - \-
   * - ``top_1g_resets``
     - Full build, two 1G ONUs. ``i_presetn`` during 1G traffic:
       ``LASER_ON_1G`` reads its written value in the first cycle after it, no
       frame is lost and no LLID deregistered. ``i_rst_n`` with 1G frames on
       the line and in the path: an ID read in the first cycle,
       ``o_pma_rx_rate`` low, ``LASER_ON_1G`` at its reset value,
       ``US1G_CODE_ERR``, ``FEC1G_CW_CORR`` and ``US1G_BUF_DROP`` zero, no
       frame from before the reset leaves after the sweep, and the ONUs time
       out, register again and deliver every frame.
     - reset in mid-traffic
     - \-
   * - ``top_1g_onu_requests``
     - Full build with the per-link model. Three 1G ONUs of two links, one
       registered with FEC. One frame sent with the next link's LLID, from
       an ONU without FEC and from the one with FEC, is dropped once and
       counts once in ``US_LLID_DROP`` on the port and on the window's link,
       none on the link whose LLID it carried, and the other frames of the
       burst are delivered. Then link 0 of a 1G ONU without FEC and of the
       one with FEC asks to deregister in a unicast 1G burst. Each gets a
       deregister REGISTER, its ``LLID_STATE`` reads QUARANTINE with its 1G
       and FEC bits, ``DEREG`` counts two, the ONU keeps its other link, and
       every word of every link's MIB agrees with the model.
     - ONU deregister request and another link's LLID at 1G
     - \-
   * - ``top_1g_fec_v``
     - Full build. A 1G ONU registered with FEC gets six host grants, each
       for one FEC frame of 326 bytes and a REPORT, which the ONU model sends
       after the frame. The frame goes clean, with /V/ in place of parity
       byte 0, 20 and 31 of its 32, with /V/ in its data, and clean again.
       Each /V/ is sent in the column of the running disparity, and nothing
       else on the line is wrong. A /V/ frame never reaches the client and
       counts once in ``US_CODE_DROP`` on the port and on its link, and in
       neither ``US_FRAME`` nor ``US_FRAMES``. Each clean frame is delivered.
       Every REPORT after a frame is taken (``US_MPCP`` and ``MPCP_REPORT``)
       and leaves the RTT as the fiber model gives it. The /V/ counts as a
       corrected symbol, because it stands for byte 0x00, and
       ``US1G_CODE_ERR`` stays zero.
     - a /V/ in a 1G FEC frame's parity marks the frame bad
     - \-
   * - ``top_code_marks``
     - Full build, a 10G ONU, a 1G ONU without FEC and one with FEC under
       host grants. Each case is one burst of a REPORT and two or three
       client frames, one of which, or the REPORT, the ONU damages: a /V/ in
       the data, in preamble bytes 1 to 4 and 5 to 7, as the last FCS byte
       and in the REPORT, /S/, /SF/ or /R/ in the data, and a K28.5 at an odd
       position, of a plain frame; a /V/ in the data, as the last data byte
       and in the REPORT, a code violation and a disparity error in the
       parity, and a K28.5 at an odd and at an even position, of an FEC
       frame; an error block, an all-control block with a reserved code and
       a block of an undefined type in place of a data block, the first and
       the last in place of the terminate block, an error block in the
       REPORT, and random codes after a /T/ in lane 0, at 10G, each sent with
       FEC parity over it. Frames of 2,004 bytes at each rate. Every frame
       that the rules make bad is dropped and counted once in
       ``US_CODE_DROP`` on the port and its link, the others are delivered
       without TUSER error, and ``US_FRAME``, ``US_MPCP``,
       ``US1G_CODE_ERR``, ``FEC1G_CW_CORR`` and ``FEC1G_SYMBOLS`` match the
       faults. Then a REGISTER_REQ with a /V/ in a plain and an FEC frame,
       and with an error block at 10G, in a discovery window: dropped and
       counted, one ``COLLISION`` for the plain frame only, and the ONU
       registers with its next REGISTER_REQ.
     - frames counted with a reason
     - \-
   * - ``top_code_drop_burst``, ``dba_code_drop_burst``,
       ``top_code_drop_burst_min``
     - Full, allocator and reduced builds, two 10G ONUs under host grants.
       Each case is one burst of a REPORT and five client frames, the middle
       one a carrier of 10 to 249 blocks whose blocks between its /S/ and
       terminate blocks the ONU replaces before FEC: all with copies of its
       /S/ block (two drops a cycle), every second one with an /S/ block
       (one a cycle), or with error and /S/ blocks in turn (one a cycle).
       Each /S/ begins a frame that the next /S/ or error block ends, and the
       last one ends at the terminate block under 64 bytes, so a run of
       ``n`` starts is ``n`` drops. Six more bursts end in a run of 20, 21,
       248 or 249 starts that takes the place of the last frame's terminate
       block too, so that the burst end cuts the last /S/ frame. The four
       good frames come first, and the first of them takes one block more
       where needed to put the last start in slot 0 or in slot 1, where its
       cycle holds three drops. Last, with the second ONU deregistered, one
       host grant carries two frames of 64 to 120 bytes, a frame of 380
       bytes before its FCS whose 48 inner blocks are /S/ copies (49 starts,
       counted from the blocks sent), and two more of 64 to 120 bytes.
       ``US_CODE_DROP`` must count every start 77 cycles after the run's last
       block (the interface's latency bound for a delivered frame plus the
       read's setup cycle, which the interface does not give for a coding
       drop, so this read is the test's own bound), 400 cycles after the
       burst and at its end,
       and on the full build the link's ``US_CODE_DROP`` as well. The good
       frames are delivered as sent, the REPORT is taken, ``BURST_OK``
       counts one, ``FEC_CW_OK`` counts every codeword of the burst, and no
       other drop, cut, correction or codeword failure is counted. A failed
       assertion fails the run.
     - every event counted, whatever the traffic
     - \-
   * - ``dba_efficiency``
     - 64 backlogged ONUs with one LLID each, random 64 to 2,000-byte
       frames, a small guarantee and a large maximum, 1 ms cycle and
       discovery closed. Payload over 16 cycles of upstream time against
       the capacity (see `Allocator figures`_), every frame delivered.
     - upstream efficiency at least 80%
     - R4
   * - ``dba_exact_fit``
     - One frame at a time queued at an idle LLID: the poll grant is T(0),
       its REPORT counts the frame, and the next grant is exactly T(R) from
       the model's arithmetic and carries the frame with a REPORT of zero.
       Frames of 64 to 2,000 bytes, on both sides of 27, 54 and 81 data
       blocks, and random ones.
     - \-
     - R2
   * - ``dba_rates``
     - 16 backlogged LLIDs in four groups (large guarantee capped at it,
       medium guarantee uncapped, small guarantee with a low cap, excess
       only), each group taking every fourth LLID in rotation order, over 24
       passes of 1 ms. Every grant between T(Gb) and T(Mb),
       one grant per pass, footprints of a pass within the cycle, the
       guaranteed rate met and the maximum never passed.
     - \-
     - R4
   * - ``dba_many_llids``
     - 128 ONUs with two LLIDs each, all backlogged, in a 250 us cycle that
       holds fewer than half of them. Every LLID is granted within half of
       ``ONU_TIMEOUT`` over 80 passes, none is deregistered, and the
       overload interrupt is set.
     - \-
     - S3
   * - ``dba_host_mix``
     - Four LLIDs under the allocator and four left to host grants written
       every cycle, with discovery open and a ninth ONU joining, over 30
       cycles. The schedule horizon stays within the bound, discovery keeps
       its period, the allocator never grants a host LLID.
     - \-
     - S4
   * - ``dba_polling``
     - 14 idle LLIDs polled at ``DBA_POLL`` and then at the ``ONU_TIMEOUT``
       limit, three timeouts each. Every poll is T(0) with a REPORT of
       zero at the interval the rules give, none times out, and two LLIDs
       without admin enable get no grant and are deregistered.
     - \-
     - R2
   * - ``dba_poll_limits``
     - ``DBA_CYCLE`` writes outside 15,625 to 125,000, whole and through
       byte strobes, read back as the nearer limit. One pass follows in
       130,000 TQ after a write of 0xFFFFFFFF, and three to five in 62,500
       TQ after a write of 0. Two idle LLIDs are polled every 24 units with
       ``DBA_POLL`` at 2^32 - 1, 2^31, 2^31 + 20,480 and 2^31 - 1, and with
       ``ONU_TIMEOUT`` at 2^32 - 1, 2^31 and 2^27 - 2^14 + 1. With both
       registers at 2^32 - 1, ``localTime`` is moved to just before the poll
       falls due, 16,382 units after the one before.
     - \-
     - \-
   * - ``dba_time_wrap``
     - ``localTime`` started 600,000 TQ before the wrap, one cycle stretched
       so that a pass runs over it. Pass spacing from ``DBA_STATUS``, the
       grants of that pass, an idle LLID's polls and traffic across it.
     - ``localTime`` wrapping during a grant
     - \-
   * - ``dba_rst``
     - ``i_rst_n`` while a pass runs under traffic. Allocator registers in
       the first cycle after the reset, reset values, no grant before an
       LLID registers again, traffic after re-registration.
     - reset in mid-traffic, first-cycle access
     - \-
   * - ``dba_random_init``
     - ``dba_exact_fit`` with two ONUs from random initial state of every
       flop.
     - nothing relies on initial values
     - \-
   * - ``dba_disc_hold_max``
     - As ``top_disc_hold_max`` on the allocator build.
     - \-
     - \-
   * - ``dba_disc_hold_end``
     - As ``top_disc_hold_end`` on the allocator build.
     - \-
     - \-
   * - ``dba_disc_period_max``
     - As ``top_disc_period_max`` on the allocator build.
     - \-
     - \-
   * - ``dba_1g_mixed``
     - Allocator build with 10G and 1G LLIDs, the 1G ones with and without
       FEC. Every 1G grant is ``T1(R)`` from the model, every 1G poll
       ``T1(0)``, one frame exactly at a 1G grant's size, a split 1G grant
       with ``OG1``, and a 1G LLID at the largest maximum rate with the
       largest 1G overheads, whose footprint is held at ``2^19 - 1``. The
       passes match the model's exact sums.
     - \-
     - C1
   * - ``alloc_1g_mixed_dba``
     - As ``full_1g_mixed_dba`` on the allocator build, without the counters.
     - upstream arrivals never overlap, at both rates
     - \-
   * - ``top_stats_mib``
     - Statistics build. Traffic both ways on eight links with every kind
       of drop: unregistered link, oversize, client error and underrun
       downstream; runts and giants, another link's LLID, CRC-8 and FCS
       errors, codewords past correction, cut bursts, lost GATEs, unknown
       MPCP opcodes and client backpressure upstream; a burst on the fiber
       at a DEREG and an ONU's own deregister request. Every word of every
       link is read and checked against the testbench's own count.
     - every frame counted with a reason, per link
     - \-
   * - ``top_stats_snapshot``
     - Snapshots of random links under full traffic both ways, each
       checked, and the snapshots plus the final reading exact for every
       counter. Then CLEAR_ALL under traffic, the BUSY time, commands
       written while BUSY refused, and a port counter clear.
     - snapshot and clear meeting events
     - \-
   * - ``top_stats_back_to_back``
     - Short and one-beat downstream frames for one link back to back, and
       that link's bursts four to a GATE carrying short frames, runts and
       faults.
     - events of one link close together at the top level
     - \-
   * - ``top_stats_err_rate``
     - One-beat downstream frames with TUSER error back to back to one link,
       one in eight a 64-byte frame, with MIB reads and snapshots of the link
       while they run. Frame events must come in 2 and in 3 cycles running,
       and every counter is checked against the per-link model.
     - sent lane at its worst-case rate at the top level
     - \-
   * - ``top_stats_rst``
     - ``i_rst_n`` inside a unicast frame with bursts on the fiber. A MIB
       read in the first cycle after it ends with PSLVERR, ``SNAP`` and
       ``STATS_STATUS`` read zero, and after the sweep every counter reads
       zero but the discard of the cut frame. Then ``i_presetn`` alone in
       mid-traffic with a read and a snapshot right after it, and the counts
       after re-registration exact.
     - reset alone, in mid-traffic, first-cycle access
     - \-
   * - ``top_stats_window_bound``
     - MIB reads of random words under full traffic both ways, each within
       the wait bound and between the events counted before and after it.
     - PREADY bound on the MIB window
     - R6
   * - ``full_split_gate``
     - Full build. One backlogged LLID alone in a 2 ms allocation cycle, so
       its grant is split in every pass, with a discovery window in every
       cycle and three ONUs registering. Discovery is enabled at the time that
       brings its GATE 10 TQ ahead of the split GATE, and a ``DISC_PERIOD``
       1 TQ longer than the cycle moves it past the split pair over 22
       passes. Every GATE of the LLID carries both halves back to back, the
       ONU uses both windows, and no burst is missed or unexpected.
     - split grant in one GATE against discovery and REGISTER_ACK requests
     - G1
   * - ``full_disc_hold_max``
     - As ``top_disc_hold_max`` on the full build.
     - \-
     - \-
   * - ``full_disc_hold_end``
     - As ``top_disc_hold_end`` on the full build.
     - \-
     - \-
   * - ``full_disc_period_max``
     - As ``top_disc_period_max`` on the full build.
     - \-
     - \-
   * - ``ds_throughput``
     - Back-to-back random frames through ``bat_ds_mac`` and ``bat_ds_pcs``
       against the model's bound and FEC buffer high-water mark. As in every
       test of this testbench, a probe of the MAC's sent-frame event checks
       the count cycle, link and bytes of each client frame against its
       terminating block on the line.
     - throughput, high-water mark at most 48, per-LLID count cycle
     - R1, A8
   * - ``ds_cw_boundary``
     - Frames ending one byte before, exactly at and one byte past a
       codeword end, /S/ in lane 0 and lane 4.
     - codeword boundary corner case
     - R1
   * - ``ds_idle_cross``
     - Idle stretches that cross a codeword boundary before a GATE and
       before a maximum frame, at every deletion deficit.
     - FEC buffer bound
     - R1
   * - ``ds_decode``
     - Mixed client, GATE and REGISTER traffic decoded by the model.
       Timestamps, GATEs cancelled for lateness and for an inactive LLID,
       GATEs at the lead, REGISTER and GATE offered together.
     - timestamp exactness
     - \-
   * - ``ds_drops``
     - Short frames (14 to 60 bytes), unregistered LLID, TUSER error,
       oversize and underrun at the MAC.
     - frames counted with a reason, count cycle of errored frames
     - A8
   * - ``ds_reset``
     - Reset in mid-frame with the frame continued from the first cycle
       after the sweep, a frame, GATE and REGISTER offered in that cycle,
       and a one-cycle reset under full traffic with a GATE waiting.
     - reset in mid-traffic
     - S6
   * - ``ds_rs_galois``
     - Downstream parity against galois, bit for bit.
     - RS(255,223) encoding
     - \-
   * - ``ds_mac_smoke``
     - ``bat_ds_mac`` alone: CRC-8, FCS, padding, MPCP frames among client
       frames, GATE lead check, throughput, reset during the sweep.
     - \-
     - \-
   * - ``ds_mac_mpcp_sample``
     - ``bat_ds_mac`` alone with ``i_cfg`` driven directly: the burst
       overheads, sync times and ``OLT_MAC`` changed once in every cycle
       from before a 1G REGISTER or 1G discovery GATE is presented to after
       its /S/, on an idle line and behind a 2,000-byte client frame, and
       with a REGISTER displacing a waiting 1G discovery GATE. Each frame is
       checked against the values of its load cycle, with no load in the two cycles after a frame is sent. ``GATE_LEAD`` is
       raised and lowered in each cycle from three before a GATE's take to
       the one after, with the first grant at the edge, and raised and
       lowered again while the GATE waits, with ``o_gate_done`` and
       ``EV_DS_GATE_CANCEL`` checked.
     - \-
     - M47, M48
   * - ``ds_mac_smoke_fv``
     - As ``ds_mac_smoke`` with the formal checkers of ``bat_ds_mac`` bound,
       which are not shipped RTL.
     - \-
     - \-
   * - ``ds_mac_mpcp_1g``
     - ``bat_ds_mac_mpcp`` with random configuration and descriptors. Every
       GATE (discovery flag and bit 4, grants, sync time of the window's rate)
       and REGISTER (sync time and laser times of the ONU's rate, FEC byte only
       with the register flag and FEC) is compared byte by byte with the frame
       layouts written in the bench. The test fails unless frames for both
       rates and a set FEC byte were seen.
     - MPCP fields of both upstream rates
     - \-
   * - ``ds_pcs_smoke``
     - ``bat_ds_pcs`` alone with random traffic from random initial state,
       descrambled and checked.
     - \-
     - \-
   * - ``ds_pcs_smoke_fv``
     - As ``ds_pcs_smoke`` with the formal checkers of ``bat_ds_pcs`` bound,
       which are not shipped RTL.
     - \-
     - \-
   * - ``ds_pcs_overflow``
     - A run of 320 data blocks with no hold, which overflows the FEC
       buffer. Fatal status, the event and idle-only output are checked,
       then traffic after the next reset.
     - overflow is a hard error
     - \-
   * - ``us_fec_correct``
     - Random bursts of full and shortened codewords with up to 16 errors,
       and every error count from 0 to 16 in a full and a one-block
       codeword.
     - every codeword with up to 16 errors corrected
     - \-
   * - ``us_fec_miscorrect``
     - 10,000 codewords with 17 to 24 errors checked against galois. Every
       frame touching a failed codeword is marked bad.
     - no miscorrection in 10,000 codewords
     - R9
   * - ``us_fec_latency``
     - Latency from input to output for every block.
     - fixed latency under 80 cycles
     - D2
   * - ``us_fec_backtoback``
     - 220 back-to-back codewords with errors, with the lane-busy
       assertion.
     - decoder rate
     - D1, D2
   * - ``us_fec_shortened``
     - Every shortened length k = 1 to 27, with errors in parity only.
     - shortened last codeword with errors only in parity
     - S1
   * - ``us_fec_cut``
     - Bursts cut inside a codeword, which must fail and be marked.
     - \-
     - \-
   * - ``us_fec_reset``
     - Reset in mid-burst from random initial state.
     - reset in mid-traffic
     - \-
   * - ``us_fec_smoke``
     - Every last-codeword size from both start slots, parity-only errors in
       a shortened codeword, 210 back-to-back codewords, codewords beyond the
       limit, bursts cut in the data and in the parity, framings the burst
       receiver never sends (a codeword start inside a codeword, a data
       block after the last, 28 data blocks, parity with no last data block,
       a burst without a codeword start), and a reset between a burst's last
       verdict and its last blocks.
     - \-
     - \-
   * - ``us_fec_spacing``
     - Codewords 33, 34 and 35 blocks after the codeword two places back,
       from both start slots, alone in their burst or behind a full
       codeword, and trains of one-codeword bursts at those distances, with
       up to 16 errors each. Which codewords are decoded comes from the
       generator's model of the lane rule.
     - spacing decoded in full
     - D1
   * - ``us_fec_overlap``
     - Codewords cut after one to four blocks with the next burst right
       behind, runs of 8 to 12 bursts cut after two to four blocks followed
       by whole ones, and one-codeword bursts back to back 0 and 2 blocks
       apart, all with errors. Codewords without a free lane or a tag entry
       leave as received, marked, and count as failed, and the others are
       decoded.
     - codewords marked bad and counted, never given another's corrections
     - D1
   * - ``us_sync_delim``
     - Delimiters at every bit offset of the word with 0, 4 and 8 tolerated
       errors, one error more lost, end delimiter at and past the
       tolerance.
     - delimiter with the tolerated bit errors and one more
     - \-
   * - ``us_sync_tolerance``
     - Bursts at plus and minus the arrival tolerance for every line block
       count mod 5, one and two codewords, and one line bit past it.
     - landing within the tolerance
     - R5
   * - ``us_sync_tight``
     - The same with windows packed as close as placement allows, so that
       many receiver reset pulses wait for the burst before them, checked to
       the cycle.
     - landing within the tolerance
     - R5
   * - ``us_sync_windows``
     - Missed, cancelled, unexpected, cut and inactive-LLID windows,
       discovery with several bursts, collisions, reset in mid-burst.
     - arrivals never overlap, each lands in its window
     - \-
   * - ``us_sync_wrap``
     - The window scenarios with ``localTime`` starting 5,000 TQ before
       the 2^32 wrap.
     - ``localTime`` wrapping during a grant
     - \-
   * - ``us_sync_tol_wrap``
     - The tolerance scenarios with ``localTime`` starting 4,096 TQ before
       the wrap, so windows and their tolerance zones span it.
     - ``localTime`` wrapping during a grant
     - R5
   * - ``us_sync_burst_wrap``
     - The tolerance scenarios with ``localTime`` starting 5,596 TQ before
       the wrap, so that it wraps while a burst leaves the receiver.
     - ``localTime`` wrapping during a grant
     - \-
   * - ``us_sync_wide_wrap``
     - The window scenarios with ``WIN_TOL`` at its largest (255 TQ) and a
       2,000 TQ receiver reset lead. ``localTime`` wraps in the discovery
       window that takes several bursts.
     - ``localTime`` wrapping during a grant
     - \-
   * - ``us_sync_wide_tol_wrap``
     - The tolerance scenarios at ``WIN_TOL`` of 255, 200 and 254 TQ with a
       2,000 TQ receiver reset lead. One expected delimiter falls exactly on
       the wrap, so its tolerance zone spans it.
     - ``localTime`` wrapping during a grant
     - \-
   * - ``us_sync_cut``
     - Bursts with the end delimiter lost, cut with the window close in the
       third or fourth parity block of the last codeword or in the block
       after it, at its first and last bit and between, for last codewords
       of 1, 2, 13 and 22 to 27 blocks in bursts of one and two codewords.
     - a burst cut after a complete codeword
     - \-
   * - ``us_sync_late_ebd``
     - Intact end delimiters whose last bit lands 1 bit before the window's
       limit, on it, and 1, 65, 66, 131, 132, 197 and 198 bits past it, in
       both slots and at the four places of the limit in a word, for last
       codewords of 1, 2, 13 and 24 to 27 blocks in bursts of one and two
       codewords. Each burst is checked for its blocks, kinds, ``BURST_CUT``
       and the receiver reset hold.
     - a burst cut after a complete codeword
     - \-
   * - ``us_sync_cut_pair``
     - Discovery windows at ``BD_TOL`` 8 in which an end delimiter ends 1 to
       39 bits past the limit and the next delimiter starts within the limit
       over its last 2 to 40 bits, every such pair the two patterns can share
       at each of the four places of the limit in a word. When the first
       block of the end delimiter's pair starts before the start of the next
       delimiter's word plus 66 bits, the older burst keeps its whole last
       codeword, both bursts count ``BURST_CUT``, the second in the cycle
       after the first, and no collision is counted. In the other windows,
       about one in eight, the new delimiter truncates the older burst as any
       delimiter inside a burst does. Its kept blocks are checked one by one,
       and a collision and only the new burst's cut are counted.
       The same line in unicast windows, where the second delimiter is
       unexpected and the link events of the cut burst are checked, and the
       next delimiter right after the end delimiter.
     - every event counted, whatever the traffic
     - M62, M63
   * - ``us_sync_lost_ebd``
     - Lost end delimiters with the limit in the third or fourth parity
       block or 1, 2, 3, 10 and 11 blocks past it, for last codewords of 1,
       2, 13 and 24 to 27 blocks in bursts of one and two codewords, without
       errors and with up to 16 symbol errors in data, parity or both. Grants
       of the largest length put the limit over 163,000 blocks past the last
       codeword. Header errors: the block after the parity reading 11, a hit
       parity header, and one, three and four header errors in bursts that
       keep their end delimiter. Full last codewords with the limit on the
       first and last bit of the fourth parity block are kept whole.
     - a shortened last codeword with errors only in parity
     - E1, E3
   * - ``us_sync_end_rules``
     - At ``BD_TOL`` 8, 4, 2 and 1: data blocks at ``BD_TOL``, 3 and 2 bit
       errors from the end delimiter at positions 5 to 26 of full and last
       codewords, a data block at ``BD_TOL`` after a full codeword's parity
       with zero to two header errors, and end delimiters at ``BD_TOL``, 3
       and 2 errors after zero to two parity header errors, each expected
       by the threshold of its position (at position 0 ``min(BD_TOL, 3)``). Discovery bursts
       that lose their end delimiter followed by others in the same window,
       and ended near the limit with the next receiver reset waiting.
       Discovery bursts truncated with their latest kept block at positions
       0, 28, 29 and 30.
     - a delimiter with the tolerated bit errors and one more
     - E1, E2, E4
   * - ``us_sync_end_threshold``
     - At ``BD_TOL`` 8, 4 and 2: end delimiters at the threshold of their
       position and one error past it, at position 0 after one and two full
       codewords and at positions 5 to 30 after last codewords of odd and
       even length, with intact parity headers and with one header error.
       Data blocks at position 0 after one and two full codewords at that
       threshold, which end the burst, and one error past it.
     - a delimiter with the tolerated bit errors and one more
     - E2, T1
   * - ``us_sync_end_rules_s13``, ``_s18``, ``_s19``, ``_s24``, ``_s29``
     - ``us_sync_end_rules`` on seeds whose random unicast bursts, ended by
       their end delimiter or cut at their limit, hold off the receiver reset
       of the discovery window that follows. The pulse must rise in the first
       cycle after the hold.
     - \-
     - \-
   * - ``us_sync_smoke``
     - Every scenario kind above on one short line, with the whole window
       list written at reset: each bit offset, the tolerance edges, lost
       delimiters, cuts, windows that close before the second block,
       overlapping discovery bursts. A reset inside a burst, then the line
       again from the start.
     - \-
     - \-
   * - ``us_mac_smoke``
     - Every frame length class at each start position, coding faults,
       CRC-8, LLID and FCS errors, client backpressure, MPCP messages with
       RTT, reset in mid-traffic. ``o_code_count`` is checked in every cycle
       against the coding drops of the blocks sent, with lane 0 carrying the
       same amount in unicast windows and no event in discovery windows, and
       ``EV_US_CODE_DROP`` must stay low.
     - frames counted with a reason
     - \-
   * - ``us_mac_code_runs``
     - Runs of back-to-back start blocks (two drops a cycle), starts each
       followed by invalid blocks, frames of a start, up to two data blocks
       and a terminate block (short of 64 bytes or of the preamble), and
       frames ended by the next start, between good frames, in unicast and discovery windows. Bursts end
       inside a frame or inside a run of starts with the last block in
       either slot, and with a frame left open before two starts (three
       drops in one cycle) or before a start and a terminate block in the
       last cycle. One-block bursts of a start
       follow bursts that left a frame open, in both slots. The cycle checks
       of ``us_mac_smoke`` apply, the sum of ``o_code_count`` must equal the
       drops sent, and every good frame is delivered.
     - three coding drops in one cycle
     - M61
   * - ``us1g_pcs_payload``
     - ``bat_us1g_pcs`` on an error-free line. Plain and FEC frames whose
       payload holds both start patterns, /T/ /R/ and every byte 1 bit from
       a special code-group, at even and odd positions and at both
       disparities. FEC frames with one bit error on each such byte. Every
       frame leaves whole and nothing is counted.
     - \-
     - M9
   * - ``us1g_pcs_lock``
     - Single bit errors at every UI of a gap, three strikes that heal, four
       that lose lock in a gap and inside plain and FEC frames of unicast and
       discovery bursts, four with three valid code-groups between them and
       with four, noise after the laser goes off, lock at every bit of the word
       followed by three violations before the first start, and code violations
       and disparity errors in gaps and frames. The unit's outputs are compared
       cycle by cycle with the generator's receiver model, and the generator
       checks that the model delivers the frames meant to pass and none of
       those meant to be lost.
     - lock kept through tolerated errors, lost on the fourth strike
     - M6, M20
   * - ``us1g_pcs_relock``
     - Lock lost by four strikes at the end of a discovery burst, then a second
       burst with the least sync time whose /I/ start at bit 1 to 31 from the
       word of the fourth strike, plain and FEC, each accepted with its
       arrival. Signal detect low for one word at each of the five words after
       the loss, and bursts that overlap at another alignment. The unit's
       outputs are compared cycle by cycle with the generator's receiver model,
       and the generator checks that the model delivers the frames meant to
       pass and none of those meant to be lost.
     - relock right after a lost lock
     - M39, M45, M46
   * - ``us1g_pcs_delimiters``
     - Starts of both kinds with 0 to 4 bit errors at every UI, the end of
       the data with every single bit error in /T/ /R/ and with two, a plain
       start 7 bit errors from the FEC start, and the figures of the
       interface specification (FEC frames) from random lines at bit error
       ratios of 10^-4 and 10^-3.
     - a delimiter with the tolerated bit errors, and one with one more
     - M7, M11
   * - ``us1g_pcs_start``
     - Lost starts: an orphan run in an accepted unicast burst (port and
       link), in a discovery burst (port), before the first start (port) and
       in a discarded burst (nothing), the first start of a unicast burst
       with 4 bit errors (unexpected and missed), a frame cut at 2,008
       bytes, and noise after a burst with no frame opened.
     - frames counted with a reason
     - M13
   * - ``us1g_pcs_timing``
     - Starts whose first UI is at each bit 0 to 15 of a word. The
       ``accept`` cycle, the hold from the 11th cycle, and a pulse left out
       or not when the start came 11 or 10 cycles before it.
     - \-
     - M14
   * - ``us1g_pcs_wrap``
     - ``us1g_pcs_timing`` with ``localTime`` starting 296 TQ before the 2^32
       wrap, so that the wrap falls among the first windows. The same checks,
       and nothing checks which window or arrival the wrap falls in.
     - localTime wrap at 1G
     - \-
   * - ``us1g_pcs_reset``
     - From random initial state. ``i_rst_n`` in the sync time after the lock,
       inside the first frame, in the cycle of the first decision and in a long
       gap, plain and FEC, then a window armed right after a reset and an
       ordinary one. The frames cut by the reset do not leave and the rest of
       their burst is unexpected. The unit's outputs are compared cycle by
       cycle with the generator's receiver model, and the generator checks that
       the model delivers the frames meant to pass and none of those meant to
       be lost.
     - reset in mid-traffic
     - \-
   * - ``us1g_pcs_errprop``
     - /V/ sent in place of one byte of a frame, in the column of the running
       disparity. FEC frames of one, two and nine blocks take it at their
       first, a middle and their last parity byte, and with two blocks also at
       the last parity byte of block 0 and the first of block 1. As controls,
       FEC and plain frames take it at preamble byte 5, in the middle of the
       data and at the last FCS byte. Each such frame shares its burst with a
       clean frame before or behind it. The generator checks that its
       receiver model delivers every /V/ frame whole, with the /V/ as byte
       0x00 and ``bad`` on its last byte, and every clean frame good, and
       that a /V/ in the parity of a discovery burst counts no collision. The
       unit's outputs are compared cycle by cycle with the model.
     - frames counted with a reason
     - \-
   * - ``us1g_fec_core_correct``
     - ``bat_us1g_fec_dec`` with 1,000 RS(255,239) blocks shortened to 1 to 239
       data bytes, each with 0 to 8 errors, some only in the parity or at both
       ends, in groups paced as a long frame brings them. The bench hands the
       decoder the check bytes of each block at full, line or random cadence
       and compares each record (tag, verdict and corrections) with the errors
       made, or with galois's decoder beyond 8 errors.
     - \-
     - \-
   * - ``us1g_fec_core_miscorrect``
     - 10,000 blocks with 9 to 12 errors, 5% of them on the taps of a shifted
       generator codeword so that they lie within 8 of another codeword. The
       bench hands the decoder the check bytes of each block at full, line or
       random cadence and compares each record (tag, verdict and corrections)
       with the errors made, or with galois's decoder beyond 8 errors.
     - miscorrection as the code gives it
     - \-
   * - ``us1g_fec_core_backtoback``
     - 400 blocks whose runs end exactly 48 cycles apart, one in ten with 9 to
       12 errors, so every stage gets a block at its budget. The bench hands
       the decoder the check bytes of each block at full cadence and compares
       each record (tag, verdict and corrections) with the errors made, or with
       galois's decoder beyond 8 errors. Only this test checks each record
       against the latency bound and the stage handshakes against their
       assertions.
     - decoder throughput at its budget
     - \-
   * - ``us1g_fec_core_abort``
     - Runs aborted after 1 to 15 check bytes, each followed by a whole run in
       the next cycle, among 300 blocks. The bench hands the decoder the check
       bytes of each block at full, line or random cadence and compares each
       record (tag, verdict and corrections) with the errors made, or with
       galois's decoder beyond 8 errors.
     - \-
     - M28
   * - ``us1g_fec_core_reset``
     - From random initial state. Resets of 1 to 4 cycles inside a block,
       between blocks and while earlier blocks are solved, with ``o_valid`` low
       during each and the next block starting in the first cycle after it. The
       bench hands the decoder the check bytes of each block at full, line or
       random cadence and compares each record (tag, verdict and corrections)
       with the errors made, or with galois's decoder beyond 8 errors.
     - reset in mid-traffic
     - \-
   * - ``us1g_fec_correct``
     - ``bat_us1g_fec`` with 300 FEC frames whose last block takes each length
       1 to 239, 0 to 8 errors a block, plain frames among them and new LLIDs
       after burst gaps, then each error count 1 to 8 in the parity only.
       Frames are built with scapy and zlib's FCS and the parity by galois.
       Every byte that leaves, its flags and context, every coding drop, and
       every codeword's verdict and ``o_sym1g`` against galois are checked,
       with each decision against the stage times and the queue, store and
       buffer bounds.
     - \-
     - \-
   * - ``us1g_fec_miscorrect``
     - 10,000 codewords of 9 to 12 errors in frames of every length, most of
       them short. Frames are built with scapy and zlib's FCS and the parity by
       galois. Every byte that leaves, its flags and context, every coding
       drop, and every codeword's verdict and ``o_sym1g`` against galois are
       checked, with each decision against the stage times and the queue, store
       and buffer bounds.
     - miscorrection as the code gives it
     - M5
   * - ``us1g_fec_budget``
     - Back-to-back minimum FEC frames through a long burst, then 6 rounds of a
       maximum FEC frame followed by minimum frames, every codeword with
       errors, the fullest correction store behind a plain maximum frame, FEC
       frames under 64 bytes, lines that break the gap behind maximum frames
       (against the queue bound only) and maximum frames back to back. Frames
       are built with scapy and zlib's FCS and the parity by galois. Every byte
       that leaves, its flags and context, every coding drop, and every
       codeword's verdict and ``o_sym1g`` against galois are checked, with each
       decision against the stage times and the queue, store and buffer bounds.
     - FEC at the full 1G line rate, buffer bound
     - M1, M19, M27, M33, M44
   * - ``us1g_fec_mixed``
     - Bursts of different links at the least gap, a maximum FEC frame and
       REPORT followed by a discovery burst, PCS errors of every kind, frames
       ended early, FEC frames under 64 bytes cut in their parity, and cuts at
       every 16th parity byte. Frames are built with scapy and zlib's FCS and
       the parity by galois. Every byte that leaves, its flags and context,
       every coding drop, and every codeword's verdict and ``o_sym1g`` against
       galois are checked, with each decision against the stage times and the
       queue, store and buffer bounds.
     - every frame leaves once with its own context, or is counted
     - M19, M24, M28, M29, M34
   * - ``us1g_fec_reset``
     - From random initial state. Resets while frames arrive, wait for decoding
       and leave, each followed by a frame in its first cycle. Frames are built
       with scapy and zlib's FCS and the parity by galois. Every byte that
       leaves, its flags and context, every coding drop, and every codeword's
       verdict and ``o_sym1g`` against galois are checked, with each decision
       against the stage times and the queue, store and buffer bounds.
     - reset in mid-traffic
     - \-
   * - ``us1g_mac_checks``
     - ``bat_us1g_mac`` with 300 client and MPCP frames with CRC-8, LLID, FCS
       and bad-mark faults, bytes two a cycle with empty and one-byte cycles,
       and random client ready. The generator builds the frames with scapy and
       zlib and gives each frame's outcome by the check order of the unit
       notes. Each outcome and its cycle, every beat (data, keep, last, err,
       link), every MPCP message field and the time of each beat offered are
       compared with it.
     - frames counted with a reason
     - M38
   * - ``us1g_mac_mpcp``
     - 300 frames, four in five MPCP, few faults. The RTT of each message
       against the generator, with the start 9, 10 and 11 UI past a TQ each
       required at least once. The generator builds the frames with scapy and
       zlib and gives each frame's outcome by the check order of the unit
       notes. Each outcome and its cycle, every beat (data, keep, last, err,
       link), every MPCP message field and the time of each beat offered are
       compared with it.
     - ranging within 1 TQ at 1G
     - M36
   * - ``us1g_mac_backtoback``
     - 400 frames back to back with no gap, mostly of 64 to 67 bytes, one in
       twenty of 2,000 bytes and three in ten REPORTs, with ready high or
       random. The generator builds the frames with scapy and zlib and gives
       each frame's outcome by the check order of the unit notes. Each outcome
       and its cycle, every beat (data, keep, last, err, link), every MPCP
       message field and the time of each beat offered are compared with it.
     - frames at the full 1G line rate
     - M38
   * - ``us1g_mac_overflow``
     - The FIFO filled to an exact level with the client stalled: a frame one
       beat too large is dropped and one that fills it exactly is committed.
       With the FIFO full, REPORT, REGISTER_ACK and REGISTER_REQ still leave as
       messages, another opcode and client frames are dropped, then frames that
       fit while the client drains. The generator builds the frames with scapy
       and zlib and gives each frame's outcome by the check order of the unit
       notes. Each outcome and its cycle, every beat (data, keep, last, err,
       link), every MPCP message field and the time of each beat offered are
       compared with it.
     - buffer bound
     - M35, M37
   * - ``us1g_mac_reset``
     - From random initial state. ``i_rst_n`` of 1 to 3 cycles in a frame well
       after the previous outcome, sometimes with a frame in the first cycle
       after it. No frame is left half delivered. The generator builds the
       frames with scapy and zlib and gives each frame's outcome by the check
       order of the unit notes. Each outcome and its cycle, every beat (data,
       keep, last, err, link), every MPCP message field and the time of each
       beat offered are compared with it.
     - reset in mid-traffic
     - \-
   * - ``disc_smoke``
     - Reset hold, registration, MPCP timeout, host deregistration and
       quarantine release, ONU deregister request, refused and missing
       REGISTER_ACK, deny with no free LLID, reset in mid-traffic.
     - deregistration with a grant in flight (unit level)
     - R7
   * - ``disc_smoke_rinit``
     - As ``disc_smoke`` from random initial state.
     - nothing relies on initial values
     - \-
   * - ``disc_smoke_fv``
     - As ``disc_smoke`` with the formal checkers of ``bat_disc`` bound, which
       are not shipped RTL.
     - \-
     - \-
   * - ``disc_smoke_fv_rinit``
     - As ``disc_smoke_rinit`` with the formal checkers of ``bat_disc`` bound,
       which are not shipped RTL.
     - nothing relies on initial values
     - \-
   * - ``disc_quar_release``
     - Quarantine at its shortest (horizon and ``ONU_TIMEOUT`` zero, so
       6,400 TQ) while the REGISTER path is held for far longer. Two
       registrations queue their REGISTERs first, then LLIDs are
       deregistered by ONU request, refused REGISTER_ACK and host, and the
       sweeper deregisters the rest by MPCP timeout and missing
       REGISTER_ACK until all 256 wait for their deregister REGISTERs. The
       path then trickles under bursts of new requests and drains, and every
       LLID is handed out once more before a deny. A scoreboard kept from
       the ports fails an LLID that reads FREE or is handed out while more
       REGISTERs are owed ahead of its deregister REGISTER than the
       REGISTER FIFO holds, or before its quarantine has run, a deregister
       REGISTER out of order or without its owner's MAC, and a REGISTER
       that hands out an LLID ahead of its deregister REGISTER.
       ``disc_quar_release_fv`` runs the same with the ownership checker
       of the proof bound. The scoreboard also runs in the ``disc_smoke``
       rows.
     - no LLID released before its deregister REGISTER is queued, none lost
     - \-
   * - ``disc_quar_release_fv``
     - As ``disc_quar_release`` with the formal checkers of ``bat_disc`` and
       the ownership checker of the proof bound.
     - no LLID released before its deregister REGISTER is queued, none lost
     - \-
   * - ``disc_rate``
     - ``bat_disc`` with REGISTER_REQs from windows of both rates and
       ``FEC_1G`` toggled. The rate and FEC bits set with the state and
       cleared at FREE, the discovery rates under each ``DISC_RATE`` and
       writes between requests, the REGISTER descriptors (deny at the
       REGISTER_REQ's rate), and the ACK and discovery request lengths at
       both rates, with the 10G sums above 65,535. A missing 1G
       REGISTER_ACK deregisters between 3,000 and 11,100 TQ after the window
       end.
     - \-
     - C2, C3, M12
   * - ``disc_largest``
     - ``bat_disc`` with ``ONU_TIMEOUT`` at 2^32 - 1, so the timeout of
       2^27 - 2^14 TQ applies. A silent LLID times out within its bounds
       while another reports, and an LLID deregistered late in a last-seen
       unit stays in quarantine for the longest time and is then released. A
       REGISTER_ACK window that ends 107,000,000 TQ ahead, about the largest
       schedule horizon, is found missing between 1,000 and 9,100 TQ after
       its end. An LLID whose REGISTER_ACK grant is never placed is
       deregistered at its REGISTER_REQ deadline, which LAST_SEEN shows.
       Time runs fast up to each limit and at its own pace across it, and
       the last-seen field wraps on the way. The scoreboard of
       ``disc_quar_release`` runs as well, with the formal checkers of
       ``bat_disc`` bound.
     - last-seen and release compares at the edge of their half range
     - \-
   * - ``disc_hold_timeout``
     - ``bat_disc`` reset with ``ONU_TIMEOUT`` written before the sweep ends:
       2^32 - 6,342, 0xFFFFFFFF, 2^31, 2^27 - 2^14 + 1, 2^27 - 2^14 and the
       reset value. Then 0xFFFFFFFF lowered during the hold, once below the
       time already held and once above it, and the reset value raised to
       0xFFFFFFFF during the hold. The hold must end ``O`` + 6,400 TQ after
       the sweep (0 or 1 TQ later), or two cycles after a lower value that
       the time held has passed. A REGISTER_REQ 200 TQ before the end gets no
       REGISTER, the first discovery request is loaded in the first cycle
       after the hold, and a REGISTER_REQ after it takes LLID 0. Time runs
       fast between the checks and at the normal rate over the first
       6,500 TQ and the last 160 TQ before each end.
       ``disc_hold_timeout_fv`` runs the same with the formal checkers bound.
     - reset hold at every 32-bit ``ONU_TIMEOUT``
     - \-
   * - ``disc_hold_timeout_fv``
     - As ``disc_hold_timeout`` with the formal checkers of ``bat_disc``
       bound, which are not shipped RTL.
     - \-
     - \-
   * - ``disc_period``
     - ``bat_disc`` with ``DISC_PERIOD`` 20,000, 1,000,000 (the reset value),
       2^31 - 1, 2^31, 2^31 + 1, 0xC000_0000 and 0xFFFFFFFF: two intervals
       each between the cycles in which discovery requests are loaded, which
       must be ``DISC_PERIOD`` or 1 TQ more, with no request between them.
       With 0 each request is loaded in the cycle after the placement of the
       one before. ``DISC_EN`` clear through the end of the hold, cleared for
       two cycles after a request, cleared for 3,000,000 TQ and for more
       than 2^32 TQ: the first window then comes one period after the last,
       or in the cycle ``DISC_EN`` is set once that has passed.
     - discovery period at every 32-bit ``DISC_PERIOD``
     - \-
   * - ``disc_rate_1g_unit``
     - ``bat_disc`` with discovery requests under ``DISC_RATE`` 0, 1 and 2 and
       random overheads, each rate and length against the rule of the unit
       notes (32,817 and 65,535 TQ at the largest overheads). Registration at
       each rate with and without FEC (REGISTER fields, ACK length,
       ``LLID_STATE`` bits and outputs), a missing REGISTER_ACK at each rate,
       rate bits kept at deregistration and cleared at release, and a deny at
       the request's rate. The expected values are computed in the bench.
     - \-
     - \-
   * - ``disc_rate_1g_unit_fv``
     - As ``disc_rate_1g_unit`` with the formal checkers of ``bat_disc`` bound,
       which are not shipped RTL.
     - \-
     - \-
   * - ``grant_smoke``
     - Placement against a model with GATE grouping, backpressure, cancels,
       a full arrival list, reset in mid-traffic and 40 s of idle before a
       discovery window.
     - windows never overlap
     - S5
   * - ``grant_smoke_rinit``
     - As ``grant_smoke`` from random initial state.
     - nothing relies on initial values
     - \-
   * - ``grant_split``
     - Split pairs from the allocator's issue stage with discovery and
       REGISTER_ACK requests offered before, between and after the halves,
       at a list with 1 to 3 free entries (with a host single offered while
       the first half waits), at a full GATE FIFO and with the second half
       withdrawn. Host groups meet discovery requests with pieces 5, 8 and 9
       cycles apart.
     - a split grant leaves in one GATE, other sources wait at most 24
       cycles for a group, and no lower source is served while a group's
       first request waits for room
     - G1, G8
   * - ``grant_gap``
     - Settings at the unit's inputs at which each term of the gap is the
       largest (at the top, where bat_regs forms ``LEAD``, the last term
       always exceeds the second and third), ``WIN_TOL`` at 0 and 255 and ``RX_RESET_LEAD`` at 0 and
       65,535 (among them the overheads zero with ``SYNC_TIME`` 5, and every
       field at its largest), each with requests of all sources placed back
       to back and a window sequence of 40, 3 and 3 TQ past the burst
       overhead, then settings changed under traffic.
     - every window follows the previous one by at least its gap, and for
       windows of one setting: bursts at opposite ends of their tolerance
       do not overlap, the decoder's overhead rule holds, each receiver
       reset comes due after the previous burst's hold on every cycle
       phase, and every codeword starts at least 34 blocks after the one
       two places before it
     - G2, G3, G4, G7
   * - ``grant_hold``
     - The register file's side played by the testbench: a raise set up in
       the cycle a request is first offered, in the cycle before a request
       is first offered (held two cycles, taken in the 3rd cycle after the
       setup cycle with the new values and placed ``LEAD + 6`` after
       ``now`` with ``GATE_LEAD`` 0 and ``WIN_TOL`` 255), in the cycle of
       an append, and in the last cycle of the burst receiver's hold and
       the next. Then 20,000 cycles of traffic with random raises taken on
       an idle schedule. In every test of the bench the busy output is
       checked each cycle against offered requests, list credits in use and
       the burst receiver's hold, and no request is taken during a hold.
     - a request meeting a raise in each cycle around its setup cycle
     - T7, T8, T9, T11
   * - ``grant_1g_place``
     - ``bat_grant`` alone with discovery and allocator requests for 10G and
       1G LLIDs and 1G discovery windows, at the reset values and at larger
       1G overheads, with an LLID's rate bit changed in the cycle after its
       request is taken. Each window starts at the latest of the previous
       end plus the previous window's own gap (``G`` or ``G1``) and the two
       earliest-arrival terms, and each list entry carries the rate taken
       with the request and the first-arrival offset of that rate. The
       extended placement proof covers the same rule for any sequence.
     - windows never overlap, at both rates
     - C4
   * - ``regs_smoke``
     - Register map against a model, strobes, W1C against a same-cycle
       event, RAM windows with the wait bound at every answer latency, APB
       access in the first cycle after each reset, access cut by
       ``i_presetn`` with the next one to the same unit and to the other.
       The receiver reset lead in use with ``RX_RESET_LEAD`` at
       ``WIN_TOL + 6``, ``+ 7``, ``+ 8``, 0 and 65,535 and ``WIN_TOL`` at 0,
       2 and 255, written in both orders, against the access cycle and the
       cycle after each write. Writes of ``WIN_TOL`` and ``RX_RESET_LEAD``
       with the schedule busy or idle in the setup and the access cycle,
       raises, equal and lower values, strobes that leave the field or
       raise its upper byte, and raises cut by ``i_presetn``: a raise set
       up while busy completes with PSLVERR and no effect, every other
       write is taken, and a raise set up while idle holds placement in
       exactly the two cycles after its setup cycle, cut or not.
       ``STATUS.SCHED_BUSY`` follows the input of the read's setup cycle.
     - first-cycle access after each reset
     - R6, R8, T8, T10
   * - ``regs_smoke_rinit``
     - As ``regs_smoke`` from random initial state.
     - nothing relies on initial values
     - \-
   * - ``regs_1g``
     - The 1G registers against a model: the clamps of ``LASER_ON_1G`` and
       ``SYNC_TIME_1G`` at 3, 4, 16,383 and 16,384 with byte strobes,
       ``DISC_RATE`` written 3, the ``LLID_STATE`` bits, the 1G port
       counters by their names in the register header and ``CNT_CLEAR``,
       and the same accesses with ``US1G_EN = 0``.
     - \-
     - M16
   * - ``stats_port_smoke``
     - Port counters under random events and clears, an event in the clear
       cycle. ``US_CODE_DROP`` adds random amounts of 0 to 3 from
       ``i_code_count``, 3 in the clear cycle, and its bit of ``i_evt`` alone
       adds nothing.
     - \-
     - \-
   * - ``stats_port_1g``
     - ``bat_stats_port`` with and without the 1G path against a counter model
       in the bench: random amounts with clears, every counter at its largest
       amount in the clear cycle, the wrap at 2^32 and a reset in mid-count.
       ``US_CODE_DROP`` adds ``i_code_count`` and the 1G bit, up to 4 in a
       cycle (in the clear cycle and across the wrap), and never its bit of
       ``i_evt``. Without the 1G path the same inputs leave every count as at
       10G.
     - no event lost
     - M43, M60
   * - ``stats_rate``
     - ``bat_stats`` with every lane at its worst-case rate (the sent lane at
       1 in 2 cycles) and random links,
       MIB reads back to back checked between the events before and after
       them, the answer time, the port counters every cycle (``US_CODE_DROP``
       from random amounts on ``i_code_count``, clears among them), and every
       counter of every link exact once traffic stops. The testbench keeps
       each event with its cycle in an associative array.
     - no event lost, MIB read bound, queue depths
     - \-
   * - ``stats_repeat``
     - As ``stats_rate`` with two links, so one link repeats on consecutive
       cycles on every lane and across the fast RAMs.
     - forwarding
     - \-
   * - ``stats_repeat_fv``
     - As ``stats_repeat`` with the formal checkers of ``bat_stats`` bound,
       which are not shipped RTL.
     - forwarding
     - \-
   * - ``stats_snapshot``
     - Snapshots back to back on links under full traffic, each checked
       between the events before and after it. At the end each link's
       snapshots and its counters add up to its events exactly.
     - snapshot meeting events
     - \-
   * - ``stats_snapshot_fv``
     - As ``stats_snapshot`` with the formal checkers of ``bat_stats`` bound,
       which are not shipped RTL.
     - snapshot meeting events
     - \-
   * - ``stats_clear``
     - CLEAR_ALL under full traffic, twice, with the events near each
       link's clear allowed on either side and all others exact.
     - clear meeting events
     - \-
   * - ``stats_clear_fv``
     - As ``stats_clear`` with the formal checkers of ``bat_stats`` bound,
       which are not shipped RTL.
     - clear meeting events
     - \-
   * - ``stats_reset``
     - ``i_rst_n`` during a snapshot and during CLEAR_ALL with traffic
       running through the sweep. No count from before the reset is read.
     - reset in mid-traffic
     - \-
   * - ``stats_reset_fv``
     - As ``stats_reset`` with the formal checkers of ``bat_stats`` bound,
       which are not shipped RTL.
     - reset in mid-traffic
     - \-
   * - ``stats_sent_rate``
     - The sent lane paced by frame blocks at its worst case. Errored
       frames end every 3 blocks, and one frame in six is a short good one
       (10 to 12 blocks) whose /T/ is followed 2 blocks later by the next
       end, so that events come in 3 cycles running. Random links, then two
       links with snapshots and MIB reads, checked as in ``stats_rate``.
     - sent queue at its worst-case load
     - \-
   * - ``stats_rate_rinit``
     - As ``stats_rate`` from random initial state.
     - nothing relies on initial values
     - \-
   * - ``stats_rate_1g``
     - As ``stats_rate`` with the 1G lane at 1 in 8 cycles beside the other
       lanes at their worst-case rates, ``US_CODE_DROP`` from both coding
       lanes on the same links, read and snapshotted as the sum of its three
       parts. ``bat_stats_port`` takes the 1G amounts and ``o_evt1g`` at
       their largest, with 10G events of the same counters in the same
       cycles and a clear among them.
     - no event lost, MIB read bound, queue depths
     - C6, M10
   * - ``stats_lane1g_rate``
     - As ``stats_rate`` on ``bat_stats`` with the 1G path built in, whose lane
       3 also carries 1G coding drops, 1 to 7 joined in one event, at up to one
       in 8 cycles.
     - no event lost, MIB read bound, queue depths
     - \-
   * - ``stats_lane1g_repeat``
     - As ``stats_repeat`` on ``bat_stats`` with the 1G path built in, whose
       lane 3 also carries 1G coding drops, 1 to 7 joined in one event, at up
       to one in 8 cycles.
     - forwarding
     - \-
   * - ``stats_lane1g_snapshot``
     - As ``stats_snapshot`` on ``bat_stats`` with the 1G path built in, whose
       lane 3 also carries 1G coding drops, 1 to 7 joined in one event, at up
       to one in 8 cycles.
     - snapshot meeting events
     - \-
   * - ``stats_lane1g_snapshot_fv``
     - As ``stats_lane1g_snapshot`` with the formal checkers of ``bat_stats``
       bound, which are not shipped RTL.
     - snapshot meeting events
     - \-
   * - ``stats_lane1g_clear``
     - As ``stats_clear`` on ``bat_stats`` with the 1G path built in, whose
       lane 3 also carries 1G coding drops, 1 to 7 joined in one event, at up
       to one in 8 cycles.
     - clear meeting events
     - \-
   * - ``stats_lane1g_reset``
     - As ``stats_reset`` on ``bat_stats`` with the 1G path built in, whose
       lane 3 also carries 1G coding drops, 1 to 7 joined in one event, at up
       to one in 8 cycles.
     - reset in mid-traffic
     - \-
   * - ``dba_recip``
     - The reciprocal divider for divisors 27 and 5 over every 21-bit
       input, one per cycle, then random inputs with gaps and a reset with
       results in flight. With rates in 128-byte units the divider sees
       inputs up to about 1,204,000.
     - fixed latency, exact floor and remainder
     - \-
   * - ``dba_random``
     - Every pass's requests against the model, in order, with random
       rates, REPORTs, registrations, ready backpressure, configuration and
       horizon, cycles of 15,625 to 125,000 TQ. Odd seeds move the horizon
       every cycle as placement does. Some passes get a capacity within
       1 TQ of ``F(0)``, of the first ``F(gb)``, of a sum of ``F(gb)`` or of
       the sum of ``F(q)``, where the pass's comparisons are met exactly.
       ``DBA_POLL`` and ``ONU_TIMEOUT`` sometimes take any 32-bit value or
       one near the timeout clamp. The test must see grants on a REPORT
       that an earlier pass already granted on.
     - pass length bound, ``DBA_PASSES``, ``DBA_RPT_DROP``, overload
       status and pulse
     - S4, A7 (unit level)
   * - ``dba_midpass``
     - LLID_CFG writes, REPORTs and registration changes inside passes and
       in the cycles around a boundary, REPORTs written in the cycle before
       the scan reads their LLID and in that cycle, deregistration of an
       LLID whose request waits for ready. The test must see REPORTs
       cleared at a boundary that found their LLID not REGISTERED.
     - no request for an LLID that is not REGISTERED, writes applied at the
       next boundary
     - A4 (random)
   * - ``dba_reset``
     - ``i_rst_n`` inside passes, after them and in the sweep, from random
       initial state, with a REPORT offered in the first cycle after each
       reset for an LLID that is not REGISTERED.
     - reset in mid-traffic, first-cycle access after reset
     - \-
   * - ``dba_wrap``
     - Passes across the 2^32 and 2^27 TQ wraps of ``localTime`` with short
       poll intervals.
     - ``localTime`` wrapping during a grant
     - \-
   * - ``dba_split``
     - Three LLIDs with rates near the largest and REPORTs of 1 to 4.5
       million bytes in cycles of 110,000 to 125,000 TQ, with ordinary burst
       overheads, and capacities that cap the first grant at either side of
       65,535 TQ. Besides the model, the testbench checks that each split
       grant is two requests back to back for one LLID, the first with
       ``last`` clear and equal to the second or 1 TQ longer.
     - grant split into two requests
     - A3
   * - ``dba_overload``
     - 256 eligible LLIDs whose guaranteed parts exceed the capacity.
     - rotation and guaranteed credit
     - S3 (unit level)
   * - ``dba_latest``
     - Sixteen LLIDs send one REPORT each and none after it. In each of six
       passes every one of them gets one grant of at least ``T(gb)`` and at
       most ``T(q)``, with no overload. One LLID is then deregistered over a
       boundary and registered again: it gets no grant, then exactly
       ``T(0)``, and a new REPORT is granted again. Twelve passes with half
       the guaranteed parts' capacity must grant every LLID on its REPORT.
     - REPORT used by every pass, REPORT of a deregistered LLID cleared
     - A1, A4 (unit level)
   * - ``dba_poll_clamp``
     - Four idle LLIDs with ``DBA_POLL`` and ``ONU_TIMEOUT`` at the largest
       values, at ``2^27`` and ``2^27 - 1``, one below the timeout clamp,
       and a ``DBA_POLL`` of 16,000 units. The testbench moves ``i_now``
       forward between passes to the unit one short of the threshold (no
       poll) and to the threshold itself (a ``T(0)`` poll of each LLID).
       The threshold is computed in the testbench from the interface
       specification, apart from the model.
     - poll threshold 16,382 units at most, stamp age across the
       ``2^27`` TQ wrap
     - A5 (unit level)
   * - ``dba_trim``
     - One LLID with ``F(gb)`` of 860 TQ and capacities of ``F(gb) - 1``,
       ``F(gb)``, ``F(gb) + 1`` and ``F(0) - 1``, then full capacity with
       the credit of the pass that left it out, then a second LLID. Grant
       lengths, ``DBA_STATUS.OVERLOAD`` and the overload pulse are checked
       against values computed in the testbench as well as the model.
     - trimmed first LLID sets OVERLOAD, ``H0`` in the capacity
     - A6, A2 (unit level)
   * - ``dba_1g_sizing``
     - ``bat_dba`` with 11 LLIDs of both rates, 1G ones with and without FEC
       and 1G overheads unlike the 10G ones, REPORTs of 1 to 12,345 bytes and
       none. In the first pass each gets exactly its ``T`` or ``T1`` (a poll
       for those without a REPORT), and in the next only those with a REPORT.
       The expected lengths are the formulas ``T(b)`` and ``T1(b)`` of the
       interface specification, written in the bench.
     - every 1G grant sized at its own rate
     - \-
   * - ``dba_1g_split``
     - A 1G LLID reporting 200,000 bytes in the longest allocation cycle. Its
       grant past 65,535 TQ goes out as the ceiling and floor of half of its
       length less ``OG1``. The expected lengths are the formulas ``T(b)`` and
       ``T1(b)`` of the interface specification, written in the bench.
     - grant split at 1G
     - \-
   * - ``dba_1g_clamp``
     - A 1G LLID with FEC at the largest maximum rate reporting 2^32 - 1 bytes
       beside a 10G LLID reporting 5,000. The 10G LLID gets its ``T`` and the
       1G LLID the rest of the capacity, split, since its footprint is held at
       2^19 - 1 and still exceeds any share. The expected lengths are the
       formulas ``T(b)`` and ``T1(b)`` of the interface specification, written
       in the bench.
     - footprint limit at 1G
     - \-
   * - ``dba_1g_trim``
     - Capacity between the REPORT-only footprints ``F1(0)`` without and with
       FEC. A 1G LLID without FEC is trimmed to the capacity less ``OG1``, and
       one with FEC gets no grant and one overload pulse. The expected lengths
       are the formulas ``T(b)`` and ``T1(b)`` of the interface specification,
       written in the bench.
     - trim at 1G
     - \-

The allocator's testbench compares each pass with the model once the pass is
over. The model takes LLID_CFG writes and registrations up to the boundary
cycle into the pass, times each REPORT's write as the allocator's FIFO does,
and uses it when it is written before the scan reads its LLID. A REPORT
written after that read is kept for the next pass, even when the pass clears
the REPORT of an LLID that was not REGISTERED at its boundary. A request
may be withdrawn before it is taken only when its LLID's REGISTERED bit
fell. The testbench also checks when BUSY, the overload pulse and
``DBA_PASSES`` change at the pass end.

The directed tests (``dba_latest``, ``dba_poll_clamp`` and ``dba_trim``) set
their inputs after a pass has ended and check the next pass, so their
expected grants follow from the allocation rules with no rotation or timing
to predict. ``dba_poll_clamp`` moves ``i_now`` forward in one step, which
the top level never does, because a threshold of 16,382 units is 0.54 s of
``localTime``.

The top-level ``dba_`` tests run on the build with the allocator
(``dv/tb/bat_tb_dba.f``), with the host's polling off unless a test says
otherwise.

Allocator figures
-----------------

The allocator tests measure the following quantities. Each is taken from the
line through the ONU model, never from the design.

- Payload is the bytes of client frames carried upstream and delivered to
  the client, from DA to FCS, which is the count of the per-LLID octet
  counters. Preambles, gaps, MPCP frames and idle fill are not payload.
- The FEC-reduced upstream capacity of a stretch of time is the MAC data
  rate times 27/31 over it. The line carries 10 Gb/s of MAC data, 64 of the
  66 bits of each block, which is 20 bytes per TQ, and FEC leaves 27 of every
  31 blocks for data, so the capacity is 20 x 27/31 bytes per TQ. The sync
  headers carry no data, and the plan's own estimate of about 82% payload is
  taken against this capacity.
- Upstream efficiency is payload over capacity for one stretch of upstream
  time as long as the measured allocation cycles, starting at the earliest
  arrival ``H0`` after the first measured boundary. A burst counts when its
  delimiter arrives inside the stretch, and every frame of it must reach the
  client.

The rate checks use the units of the allocation rules. A guarantee ``Gb``
counts REPORT units (frame with FCS plus 20). Each group of ``dba_rates``
sends frames of one length, and ``Gb`` is a whole number of them, so a grant
of at least T(Gb) carries at least ``Gb`` units, because the ONU sends every
frame that its REPORT counted in the granted bytes. The maximum is checked in
client bytes. A grant of at most T(Mb) holds at most two data blocks beyond
D(Mb), from the rounding to whole TQ, and each frame of ``f`` bytes with FCS
takes ``ceil((f + 9) / 8)`` blocks behind the 10-block REPORT, so ``n`` frames
in it carry at most ``Mb + 27 - 9n`` bytes, and at most ``Mb + 18`` bytes a
pass.

A pass offers its last request within 4,096 cycles of its boundary and the
GATE queue drains in 200 TQ, so the tests take every GATE of a pass to leave
within 3,576 TQ of the boundary and bin GATEs to passes by their timestamps.
A poll is due at the first boundary at which the age reaches
``P = min(DBA_POLL >> 11, min(ONU_TIMEOUT, 2^27 - 2^14) >> 13)`` units of 2,048 TQ, so the
boundaries of two polls are more than ``P - 1`` units and at most ``P`` units
plus one cycle apart, and their GATEs that much and the pass spread.

``dba_host_mix`` reads the schedule horizon through a read-only probe of the
``o_horizon`` port of ``bat_grant`` in ``bat_olt``, and checks the same bound
from the line as each window's end plus ``LASER_OFF + GUARD`` less its GATE's
timestamp. ``W`` is taken as the largest sum of footprints of discovery,
REGISTER_ACK and host windows whose GATEs leave within ``DBA_CYCLE`` plus
400 TQ of each other, which is never less than what those sources place in
one allocation cycle.

The top-level statistics tests keep their own record of each event that a
link's counters must count, with the first and last cycle in which the
interface specification lets the design count it. Downstream frames come
from the client port and the line, upstream frames from the client port,
windows from the GATEs on the line, and bursts, drops and MPCP frames from
the ONU model and the faults that the fiber model puts into bursts. A read or
snapshot must lie between the events certainly and possibly counted since
the link's last zeroing, so the checks do not depend on the design's own
timing. The fiber model's faults are:

- a codeword put past correction by 17 to 20 symbol errors in its parity,
  alone or with a frame's CRC-8 byte or one of its data bits hit,
- an end delimiter with 12 bit errors, so that the burst is cut at its
  window end,
- 1 to 16 correctable symbol errors in one codeword,
- a unicast GATE lost on the way to its ONU,
- client frames sent with another link's LLID in their preamble.

The window edge tests (``top_min_overhead``, ``top_late_ebd``,
``top_lost_ebd``, ``top_ebd_tolerance``, ``top_rx_lead``, ``top_sched_busy``,
``top_lead_floor``, ``top_short_window``) place bursts to the
line bit. Their ONUs have fibers whose
two delays add up to a whole number of TQ, so the RTT that the OLT measures
does not depend on the rounding of the timestamp that set the ONU's clock, and
each window is known exactly from its GATE. The testbench places a planned
burst against that window, at a delimiter offset or with its last bit at an
offset from the limit (window end plus ``WIN_TOL``), and then expects the
RTT that the burst's REPORT gives for the next window. The ONU model can be
told to send past its grant, to leave out the end delimiter, and to build
bursts early enough to be moved 510 TQ earlier. Symbol errors go into
distinct symbols of the last codeword, one payload bit each, so that the
sync headers stay intact.
Bit errors can also go into distinct bits of the end delimiter and of the
sync headers of the last four parity blocks. Bit 0 of the end delimiter is
never hit, because the delimiter would then read sync header 11 and a lost
delimiter could not be found from the parity headers.

Before they raise ``WIN_TOL`` or ``RX_RESET_LEAD``, these tests stop the
window sources and read ``STATUS`` until ``SCHED_BUSY`` is clear, as the
interface specification asks of the host.

``top_rx_lead`` takes each pulse's rise cycle from the window start (the
GATE's start time plus the RTT), less the lead in use, as the first cycle
whose ``localTime`` reaches it. It then applies the holds of the bursts that
landed and the 9-cycle spacing of pulses, as the interface specification
states them.

``full_split_gate`` measures how close discovery came to each split pair by
the GATE timestamps and fails when no discovery GATE lands within 12 TQ
before one split GATE and after another, because the sweep then missed the
requests it is meant to bring together.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/tb/bat_cover.sv``,
with those of the allocator in ``dv/tb/bat_cover_dba.sv`` and those of the
statistics in ``dv/tb/bat_cover_stats.sv``, which only the file lists with
those units include. The groups of the 1G units are in
``dv/tb/bat_cover_us1g_pcs.sv``, ``dv/tb/bat_cover_us1g_fec.sv`` and
``dv/tb/bat_cover_us1g_mac.sv``, which the 1G unit benches and the allocator
and full builds include. Each group is a module bound to one unit. Most
groups read only the unit's ports. The allocator's scan, REPORT table and
excess phase decide their rules inside a pass, so their groups also read named
pipeline signals of those submodules, and the queue group of
``bat_stats_group`` reads the pop of each slow queue. A rename of such a
signal breaks the coverage build, which ``make lint`` reads as well.

The 1G groups read these named signals, because the ports cannot tell:

- ``bat_us1g_pcs``: the gearbox's burst start marker (``cg_word``), which is
  the lock, the decoded code-groups (``dec``) and the lost lock (``lost``).
- ``bat_us1g_pcs_frame``: the running disparity, the open frame's state
  (``state_r``) and the code-group history (``word``, ``ahead``, ``hist_r``,
  ``plain_at``, ``fec_at``). The disparity error and the code violation are
  taken at the first code-group of each word, which the step classes in the
  column of the registered running disparity.
- ``bat_us1g_fec``: the frame buffer's pointers (``write_r``,
  ``read_ptr_r``).
- ``bat_us_mac``: the 10G message before the merge (``msg10_valid``).

The high-water point of the 1G frame buffer is a level of 1,000 words (2,000
bytes), a maximum frame held whole. The unit notes (bat_us1g_fec, Budgets)
put the most that any line holds at 2,044 bytes and 32 bytes of padding, so
the point marks the neighbourhood of that bound, which only a 2,000-byte frame
reaches. Overflow of the buffer is a fault that the line rate cannot cause and
has no point.

A point is counted in every testbench whose file list includes its file, and
Verilator counts it with ``--coverage-user``. The coverage summary lists each
point with its hits and the tests that hit it. Every point must be hit at
least once, unless the table of unreachable points below gives the reason
that no stimulus can reach it. ``make coverage`` also fails when a compiled
point is missing from the table or a point of the table is not compiled.

The last column gives up to two tests of the coverage list, in list order,
that hit each point in the ``make coverage`` run of the two-core CI timing
of release 1.1 (31 runs, all passed).

.. list-table::
   :header-rows: 1
   :widths: 26 14 40 20

   * - cover point
     - bound to
     - condition
     - hit by
   * - ``c_rst_mid_traffic``
     - ``bat_olt``
     - ``i_rst_n`` asserted alone with the downstream laser on
     - ``full_rst_datapath``
   * - ``c_presetn_mid_traffic``
     - ``bat_olt``
     - ``i_presetn`` asserted alone with the downstream laser on
     - ``full_rst_apb``
   * - ``c_presetn_mid_upstream``
     - ``bat_olt``
     - ``i_presetn`` low while an upstream frame is offered
     - ``full_rst_apb``
   * - ``c_gate_cancel_late``
     - ``bat_ds_mac``
     - a GATE for an active LLID cancelled, which only lateness can cause
     - ``ds_mac_smoke``, ``ds_reset``
   * - ``c_gate_cancel_dereg``
     - ``bat_ds_mac``
     - a unicast GATE cancelled for an inactive LLID
     - ``ds_mac_smoke``
   * - ``c_gate_four_grants``
     - ``bat_ds_mac``
     - a GATE with four grants sent
     - ``ds_mac_smoke``
   * - ``c_gate_discovery``
     - ``bat_ds_mac``
     - a discovery GATE taken
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_reg_deny_taken``
     - ``bat_ds_mac``
     - a REGISTER with the deny flag taken
     - ``ds_reset``
   * - ``c_reg_dereg_taken``
     - ``bat_ds_mac``
     - a REGISTER with the deregister flag taken
     - ``top_stats_mib``, ``ds_mac_smoke``
   * - ``c_reg_meets_gate``
     - ``bat_ds_mac``
     - REGISTER and GATE offered together, REGISTER taken
     - ``top_stats_mib``, ``ds_mac_smoke``
   * - ``c_rst_mid_ds_frame``
     - ``bat_ds_mac``
     - ``i_rst_n`` asserted inside a client frame
     - ``full_rst_datapath``, ``ds_reset``
   * - ``c_ds_back_to_back``
     - ``bat_ds_mac``
     - a client frame starts in the cycle after the last beat of another
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_start_lane4``
     - ``bat_ds_mac``
     - a frame starts at byte 4 of a block
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_start_slot1``
     - ``bat_ds_mac``
     - a frame starts in slot 1
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_error_block``
     - ``bat_ds_mac``
     - a block of eight /E/ leaves the MAC
     - ``top_stats_mib``, ``ds_mac_smoke``
   * - ``c_cw_end_exact``
     - ``bat_ds_pcs``
     - a frame's last byte is the last byte of codeword data position 26
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_cw_end_past``
     - ``bat_ds_pcs``
     - a frame's last byte is the first byte of data position 0
     - ``top_stats_mib``, ``top_1g_traffic``
   * - ``c_sop_phase_last``
     - ``bat_ds_pcs``
     - an /S/ block at data position 26
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_sop_after_idle_cross``
     - ``bat_ds_pcs``
     - an /S/ block after an idle stretch that crossed a codeword boundary
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_fec_buf_above_32``
     - ``bat_ds_pcs``
     - FEC buffer occupancy above 32 blocks, mirrored from the ports
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_fec_buf_above_40``
     - ``bat_ds_pcs``
     - FEC buffer occupancy above 40 blocks
     - ``ds_pcs_overflow``
   * - ``c_tol_plus_mod0`` to ``c_tol_plus_mod4``
     - ``bat_us_sync``
     - a unicast delimiter exactly ``WIN_TOL`` late, the burst's line blocks (data, parity, both delimiters) 0 to 4 mod 5
     - ``us_sync_smoke``, ``us_sync_tolerance``
   * - ``c_tol_minus_mod0`` to ``c_tol_minus_mod4``
     - ``bat_us_sync``
     - the same exactly ``WIN_TOL`` early
     - ``us_sync_smoke``, ``us_sync_tolerance``
   * - ``c_wrap_in_burst``
     - ``bat_us_sync``
     - ``localTime`` wraps at 2^32 while a burst leaves the receiver
     - ``us_sync_burst_wrap``
   * - ``c_window_over_wrap``
     - ``bat_us_sync``
     - a window that spans the wrap is popped
     - ``full_1g_wrap``
   * - ``c_window_cancelled_popped``
     - ``bat_us_sync``
     - the window of a cancelled GATE is popped
     - ``us_sync_smoke``
   * - ``c_discovery_burst``
     - ``bat_us_sync``
     - a burst accepted in a discovery window
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_rx_reset_pulse``
     - ``bat_us_sync``
     - a receiver reset pulse
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_fec_both_lanes``
     - ``bat_us_fec``
     - a codeword starts less than 16 cycles after the previous one, so both lanes are busy
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_fec_three_pending``
     - ``bat_us_fec``
     - three codewords in the decoder without a verdict
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_fec_short_parity_only``
     - ``bat_us_fec``
     - a shortened last codeword corrected while its data blocks leave unchanged (errors in parity only)
     - ``top_stats_mib``, ``us_fec_smoke``
   * - ``c_fec_single_block``
     - ``bat_us_fec``
     - a codeword of one data block
     - ``full_rst_datapath``, ``top_stats_mib``
   * - ``c_fec_sixteen_corrected``
     - ``bat_us_fec``
     - a codeword with 16 symbols corrected
     - ``us_fec_smoke``, ``us_fec_overlap``
   * - ``c_fec_lane_taken``
     - ``bat_us_fec``
     - a codeword whose first pair is less than 17 cycles after that of the codeword two places back
     - ``us_fec_overlap``
   * - ``c_fec_tags_full``
     - ``bat_us_fec``
     - a burst that starts with 8 others started in the 54 cycles before it
     - ``us_fec_overlap``
   * - ``c_rtt_over_wrap``
     - ``bat_us_mac``
     - an MPCP message whose timestamp lies before the wrap and its arrival after it
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_msg_queue_full``
     - ``bat_us_mac``
     - an MPCP message offered to a full queue
     - ``us_mac_smoke``
   * - ``c_report_queue_full``
     - ``bat_us_mac``
     - a REPORT offered to a full queue
     - ``us_mac_smoke``
   * - ``c_rst_mid_us_frame``
     - ``bat_us_mac``
     - ``i_rst_n`` asserted inside an upstream client frame
     - ``us_mac_smoke``
   * - ``c_us_hold_long``
     - ``bat_us_mac``
     - upstream TVALID held for 1,000 cycles without TREADY
     - ``top_stats_mib``
   * - ``c_longest_frame``
     - ``bat_us_mac``
     - an upstream frame of 1,996 bytes delivered
     - ``us_mac_smoke``
   * - ``c_shortest_frame``
     - ``bat_us_mac``
     - an upstream frame of 60 bytes delivered
     - ``us_mac_smoke``
   * - ``c_dereg_host``
     - ``bat_disc``
     - a deregister REGISTER after a DEREG write
     - ``top_stats_mib``, ``disc_smoke``
   * - ``c_dereg_onu_request``
     - ``bat_disc``
     - a deregister REGISTER after an ONU's deregister request
     - ``top_stats_mib``, ``disc_smoke``
   * - ``c_dereg_ack_refused``
     - ``bat_disc``
     - a deregister REGISTER after a refused REGISTER_ACK
     - ``disc_smoke``
   * - ``c_dereg_timeout``
     - ``bat_disc``
     - a deregister REGISTER for a registered LLID with no other cause (MPCP timeout)
     - ``disc_smoke``
   * - ``c_dereg_no_ack``
     - ``bat_disc``
     - a deregister REGISTER for an LLID never registered (missing REGISTER_ACK)
     - ``disc_smoke``, ``disc_rate_1g_unit``
   * - ``c_register_deny``
     - ``bat_disc``
     - a REGISTER with the deny flag queued
     - ``disc_smoke``, ``disc_rate_1g_unit``
   * - ``c_llid_reused``
     - ``bat_disc``
     - a REGISTER hands out again an LLID that was deregistered since the
       reset, so its quarantine has ended
     - ``disc_smoke``, ``disc_rate_1g_unit``
   * - ``c_request_in_hold``
     - ``bat_disc``
     - a REGISTER_REQ offered while discovery is held after reset
     - ``disc_smoke``
   * - ``c_hold_ends``
     - ``bat_disc``
     - the discovery hold ends
     - ``full_rst_datapath``, ``full_rst_apb``
   * - ``c_report_meets_host``
     - ``bat_disc``
     - a REPORT and a host window access to the same LLID in one cycle
     - ``disc_smoke``
   * - ``c_gate_two_grants``
     - ``bat_grant``
     - a GATE group of two grants leaves
     - ``grant_hold``, ``grant_gap``
   * - ``c_gate_three_grants``
     - ``bat_grant``
     - a GATE group of three grants leaves
     - ``grant_hold``, ``grant_gap``
   * - ``c_gate_four_placed``
     - ``bat_grant``
     - a GATE group of four grants leaves
     - ``grant_hold``, ``grant_gap``
   * - ``c_discovery_meets_host``
     - ``bat_grant``
     - a discovery request and a host request in one cycle
     - ``grant_hold``, ``grant_gap``
   * - ``c_schedule_caught_up``
     - ``bat_grant``
     - the schedule pointer falls behind ``localTime`` and is moved up
     - ``full_rst_apb``, ``top_stats_mib``
   * - ``c_rtt_write_meets_host``
     - ``bat_grant``
     - an RTT write and a host RTT read in one cycle
     - ``grant_gap``
   * - ``c_window_over_wrap_placed``
     - ``bat_grant``
     - a window that spans the wrap is handed to the receiver
     - ``full_1g_wrap``
   * - ``c_host_request_waits``
     - ``bat_grant``
     - a host request held back with no discovery request ahead of it
     - ``grant_hold``, ``grant_gap``
   * - ``c_apb_first_after_rst``
     - ``bat_regs``
     - APB setup phase in the first cycle after ``i_rst_n`` is released
     - ``full_rst_datapath``, ``regs_smoke_rinit``
   * - ``c_apb_first_after_presetn``
     - ``bat_regs``
     - APB setup phase in the first cycle after ``i_presetn`` is released
     - ``full_rst_apb``, ``regs_smoke_rinit``
   * - ``c_apb_in_rst``
     - ``bat_regs``
     - an access completes while ``i_rst_n`` is low
     - ``regs_smoke_rinit``
   * - ``c_presetn_mid_access``
     - ``bat_regs``
     - ``i_presetn`` asserted while an access waits for PREADY
     - ``regs_smoke_rinit``
   * - ``c_presetn_cuts_window``
     - ``bat_regs``
     - the same for a RAM window access
     - ``regs_smoke_rinit``
   * - ``c_window_llid_cfg``, ``c_window_llid_report``, ``c_window_rtt``,
       ``c_window_onu_mac_lo``, ``c_window_onu_mac_hi``,
       ``c_window_last_seen``, ``c_window_llid_state``
     - ``bat_regs``
     - an access completes without error in each of the seven RAM windows
     - ``top_apb_windows``, ``top_apb_cut``
   * - ``c_window_in_sweep``
     - ``bat_regs``
     - a RAM window access ends with PSLVERR during the sweep
     - ``full_rst_datapath``, ``regs_smoke_rinit``
   * - ``c_window_most_waits``
     - ``bat_regs``
     - a RAM window access with 7 wait states
     - ``regs_smoke_rinit``
   * - ``c_undefined_address``
     - ``bat_regs``
     - PSLVERR outside the RAM windows
     - ``regs_smoke_rinit``
   * - ``c_w1c_meets_event``
     - ``bat_regs``
     - a W1C write of an interrupt bit in the cycle of its event
     - ``regs_smoke_rinit``
   * - ``c_bd_tol_clamped``
     - ``bat_regs``
     - a BD_TOL write above 8
     - ``regs_smoke_rinit``
   * - ``c_dereg_refused``
     - ``bat_regs``
     - a DEREG write refused while the previous one waits
     - ``regs_smoke_rinit``
   * - ``c_report_backpressure``
     - ``bat_regs``
     - a REPORT offered while ``o_rpt_ready`` is low
     - unreachable
   * - ``c_irq``
     - ``bat_regs``
     - ``o_irq`` high
     - ``full_rst_apb``, ``regs_smoke_rinit``
   * - ``c_clear_meets_event``
     - ``bat_stats_port``
     - CNT_CLEAR in the cycle of an event
     - ``stats_clear``, ``stats_sent_rate``
   * - ``c_pcs1g_lock``
     - ``bat_us1g_pcs``
     - comma alignment locks at the start of a burst (the gearbox's burst start
       marker)
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_lock_lost``
     - ``bat_us1g_pcs``
     - the fourth strike loses the lock
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_relock``
     - ``bat_us1g_pcs``
     - a lock after a lost lock with no receiver reset pulse between them, so
       in the same burst or a later burst of the same window
     - ``top_1g_traffic``, ``us1g_pcs_timing``
   * - ``c_pcs1g_os_idle1``
     - ``bat_us1g_pcs``
     - /I1/ (K28.5 at an even position and D5.6) decoded
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_os_idle2``
     - ``bat_us1g_pcs``
     - /I2/ (K28.5 at an even position and D16.2) decoded
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_os_start``
     - ``bat_us1g_pcs``
     - /S/ at an even position decoded
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_os_fec_start``
     - ``bat_us1g_pcs``
     - /SF/ at an even position decoded
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_os_term``
     - ``bat_us1g_pcs``
     - /T/ decoded
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_os_extend``
     - ``bat_us1g_pcs``
     - /R/ decoded
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_os_errprop``
     - ``bat_us1g_pcs``
     - /V/ decoded
     - ``us1g_pcs_timing``
   * - ``c_pcs1g_fec_data_end``
     - ``bat_us1g_pcs``
     - the last FCS byte of an FEC frame leaves, found by the /T/ /R/ after the
       data
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_fec_parity_end``
     - ``bat_us1g_pcs``
     - an FEC frame ends whole after its parity, by the /T/ /R/ after it
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_code_error``
     - ``bat_us1g_pcs``
     - ``o_code_err`` counts an invalid code-group
     - ``top_1g_line_errors``, ``us1g_pcs_timing``
   * - ``c_pcs1g_accept``
     - ``bat_us1g_pcs``
     - a burst accepted in its window
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_pcs1g_cut``
     - ``bat_us1g_pcs``
     - a frame cut at the window's limit
     - ``top_1g_line_errors``, ``us1g_pcs_timing``
   * - ``c_pcs1g_collision``
     - ``bat_us1g_pcs``
     - a collision reported in a discovery window
     - ``us1g_pcs_timing``
   * - ``c_pcs1g_disparity_error``
     - ``bat_us1g_pcs_frame``
     - the first code-group of a word is valid only in the column of the other
       running disparity
     - ``top_1g_line_errors``, ``us1g_pcs_timing``
   * - ``c_pcs1g_code_violation``
     - ``bat_us1g_pcs_frame``
     - the first code-group of a word is in neither column
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_fec1g_frame_fec``
     - ``bat_us1g_fec``
     - an FEC frame enters the frame buffer
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_fec1g_frame_plain``
     - ``bat_us1g_fec``
     - a plain frame enters the frame buffer
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_fec1g_frame_marked``
     - ``bat_us1g_fec``
     - a frame leaves marked bad
     - ``top_1g_line_errors``
   * - ``c_fec1g_cw_corrected``
     - ``bat_us1g_fec``
     - a codeword corrected
     - ``top_1g_line_errors``, ``us1g_fec_mixed``
   * - ``c_fec1g_cw_failed``
     - ``bat_us1g_fec``
     - an uncorrectable codeword
     - ``top_1g_line_errors``
   * - ``c_fec1g_buf_high_water``
     - ``bat_us1g_fec``
     - the frame buffer holds at least 1,000 words (2,000 bytes, a maximum
       frame whole), against the budget's 2,044 bytes and 32 of padding
     - ``us1g_fec_mixed``
   * - ``c_mac1g_client``
     - ``bat_us1g_mac``
     - a frame committed to the output FIFO
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_mac1g_mpcp``
     - ``bat_us1g_mac``
     - a frame passed on as an MPCP message
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_mac1g_crc8``
     - ``bat_us1g_mac``
     - a frame dropped for its CRC-8
     - ``top_1g_line_errors``, ``us1g_mac_checks``
   * - ``c_mac1g_llid``
     - ``bat_us1g_mac``
     - a frame dropped for its LLID
     - ``us1g_mac_checks``
   * - ``c_mac1g_fcs``
     - ``bat_us1g_mac``
     - a frame dropped for its FCS
     - ``top_1g_line_errors``, ``us1g_mac_checks``
   * - ``c_mac1g_mpcp_drop``
     - ``bat_us1g_mac``
     - an MPCPDU dropped (unknown opcode or decoder mark)
     - ``us1g_mac_checks``, ``us1g_mac_overflow``
   * - ``c_mac1g_overflow``
     - ``bat_us1g_mac``
     - a frame dropped because the output FIFO is full
     - ``us1g_mac_overflow``
   * - ``c_mac1g_marked``
     - ``bat_us1g_mac``
     - a frame with a failed codeword reaches the MAC
     - ``top_1g_line_errors``, ``us1g_mac_checks``
   * - ``c_mac1g_register_req``
     - ``bat_us1g_mac``
     - a REGISTER_REQ parsed in a discovery window
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_mac1g_fifo_held``
     - ``bat_us1g_mac``
     - the output FIFO offers a beat that is not taken
     - ``us1g_mac_checks``, ``us1g_mac_overflow``
   * - ``c_merge_1g_after_10g``
     - ``bat_us_mac``
     - a 1G frame's first beat taken in the cycle after a 10G frame's last beat
     - ``us_mac_smoke``
   * - ``c_merge_10g_after_1g``
     - ``bat_us_mac``
     - a 10G frame's first beat taken in the cycle after a 1G frame's last beat
     - ``us_mac_smoke``
   * - ``c_merge_msg_both``
     - ``bat_us_mac``
     - MPCP messages of both paths offered to the merge in one cycle (reads
       ``msg10_valid``)
     - ``us_mac_smoke``
   * - ``c_rate_switch_to_1g``
     - ``bat_us_sync``
     - ``o_pma_rx_rate`` rises with the receiver reset pulse, a 1G window after
       a 10G one
     - ``us_sync_smoke``, ``top_1g_traffic``
   * - ``c_rate_switch_to_10g``
     - ``bat_us_sync``
     - ``o_pma_rx_rate`` falls with the pulse, a 10G window after a 1G one
     - ``us_sync_smoke``
   * - ``c_burst_1g_ok``
     - ``bat_us_sync``
     - a 1G burst accepted, from ``i_evt1g``
     - ``us_sync_smoke``, ``top_1g_traffic``
   * - ``c_collision_1g``
     - ``bat_us_sync``
     - a 1G collision, from ``i_evt1g``
     - ``us_sync_smoke``
   * - ``c_disc_window_1g``
     - ``bat_disc``
     - a 1G discovery window requested
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_register_req_1g``
     - ``bat_disc``
     - a REGISTER_REQ of a 1G discovery window taken
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_register_1g``
     - ``bat_disc``
     - a REGISTER sent with the 1G overheads
     - ``top_1g_traffic``, ``top_1g_line_errors``
   * - ``c_ev_*``, the event name in lower case
     - each owning unit
     - each of the 32 port events pulses, from the unit that owns it, so every
       port counter becomes non-zero (``c_ev_us_code_drop``: a non-zero
       ``o_code_count`` of ``bat_us_mac``)
     - each by one test at least, listed in the summary
   * - ``c_cut_pair``
     - ``bat_us_sync``
     - one window close cuts a discovery burst and turns the end delimiter
       of the burst before it, past the limit, into a cut
     - ``us_sync_cut_pair``
   * - ``c_code_count_three``
     - ``bat_us_mac``
     - three 10G coding drops in one cycle, a burst that ends on an /S/
       block in the second slot after an /S/ in the first, inside a frame
     - ``us_mac_code_runs``
   * - ``c_dba_overload``
     - ``bat_dba``
     - the overload pulse, at the end of a pass that left an LLID out or
       served its first LLID with less than ``F(gb)``
     - ``dba_random``, ``dba_split``
   * - ``c_dba_split``
     - ``bat_dba``
     - the first half of a grant split at 65,535 TQ is taken
     - ``dba_split``
   * - ``c_dba_credit_carried``
     - ``bat_dba_scan``
     - an eligible LLID enters a pass with credit kept from a pass that left
       it out
     - ``dba_random``, ``dba_split``
   * - ``c_dba_first_cut``
     - ``bat_dba_scan``
     - the first LLID that wants a grant is served with footprint ``K``,
       because its ``F(gb)`` exceeds ``K``
     - ``dba_random``, ``dba_split``
   * - ``c_dba_poll_age``
     - ``bat_dba_scan``
     - an LLID that was eligible in the last pass and wants no bytes is polled
       because its age reached the threshold
     - ``dba_random``, ``dba_poll_clamp``
   * - ``c_dba_poll_clamp``
     - ``bat_dba_scan``
     - the same with the threshold at 16,382 units, set by the clamped
       ``ONU_TIMEOUT``
     - ``dba_poll_clamp``
   * - ``c_dba_report_meets_pass``
     - ``bat_dba_rpt``
     - a queued REPORT waits a cycle because the scan reads its LLID
     - ``dba_random``, ``dba_split``
   * - ``c_dba_round1`` to ``c_dba_round4``
     - ``bat_dba_excess``
     - excess round 1, 2, 3 or 4 gives a served LLID part of its share
     - ``dba_efficiency``, ``dba_rates``
   * - ``c_dba_remainder``
     - ``bat_dba_excess``
     - a served LLID takes part of what the rounds left
     - ``dba_random``
   * - ``c_stats_forward_1`` to ``c_stats_forward_3``
     - ``bat_stats_bank``
     - an operation whose nearest write ahead to the same link is one, two or
       three operations ahead, so it takes the forwarded word
     - ``top_stats_back_to_back``, ``top_stats_err_rate``
   * - ``c_stats_snap_meets_event``
     - ``bat_stats_bank``
     - a snapshot and an event of one link on one RAM, at most three cycles
       apart
     - ``stats_sent_rate``
   * - ``c_stats_clear_meets_event``
     - ``bat_stats_bank``
     - CLEAR_ALL reaches a link while an event of that link is in the RAM's
       pipeline
     - ``stats_clear``
   * - ``c_stats_queue_high``
     - ``bat_stats_group``
     - an event offered to a slow queue that holds two entries, the most that
       the unit notes (bat_stats, Queues) derive
     - ``stats_sent_rate``

Unreachable points
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - cover point
     - reason
   * - ``c_report_backpressure``
     - REPORTs reach ``bat_regs`` at most one in 4 cycles (the outcome lane of
       ``bat_us_mac``), and its FIFO of 8 drains in every cycle in which the
       host does not use the LLID_REPORT RAM, which one APB access does for
       one cycle at most. The FIFO therefore never fills, which
       ``bat_regs_win`` asserts, and ``o_rpt_ready`` is low only in reset and
       the sweep. No REPORT arrives then, because ``i_rst_n`` empties the
       expected-arrival list and every burst after it is unexpected.

The FEC buffer occupancy is rebuilt from the PCS ports as the kept input
blocks less the data blocks on the line, with the idle deletion mirrored from
the first cycle after the sweep. It trails the PCS's own count by 6 cycles.
With legal traffic the downstream testbenches have seen at most 34 blocks
displaced. The 251 blocks of a maximum frame span at most nine 31-block
codeword periods on the line, so we expect legal traffic to stay near 38
blocks, and ``c_fec_buf_above_40`` to be reached only by the overflow test.

Coverage
--------

The target is 90% of the lines and 90% of the branches of the shipped RTL,
which is every source file of the three shipped file lists, each counted once
with the hits of every run merged. Verilator 5.052 has no separate branch
switch. Its line coverage also records both arms of each ``if``, ``case`` and
conditional operator, and the summary reports those as branches. The summary
gives both figures before and after the exclusions below, each file's own
figures, and every cover point with its hits and the tests that hit it.

The summary also gives the figures of each unit, a unit being its top file
and the files of its submodules, whose names extend the top file's name
(``bat_us1g_pcs`` with ``bat_us1g_pcs_align`` to ``bat_us1g_pcs_win``). The
units of the 1.25 Gb/s path and its control plane are held to 90% of their
lines and of their branches on their own, after the exclusions:
``bat_us1g_pcs``, ``bat_us1g_fec``, ``bat_us1g_mac``, ``bat_us_mac_merge``,
``bat_us_sync_arm``, ``bat_us_sync``, ``bat_us_mac``, ``bat_grant``,
``bat_dba``, ``bat_disc``, ``bat_regs``, ``bat_stats`` and ``bat_ds_mac``.
``bat_us_mac_merge`` and ``bat_us_sync_arm`` also count in the figures of
``bat_us_mac`` and ``bat_us_sync``.

``make coverage`` runs the tests of ``dv/tests/coverage.txt`` under Verilator,
each on the seeds that this list gives, and fails when:

- a test fails that is not in ``dv/tests/known_fail.txt``,
- a test does not build or cannot start (missing input, failed generator),
  whether it is a known failure or not,
- a figure after the exclusions is below 90%, over the whole RTL or over one
  of the units above,
- a cover point is not hit and the plan does not list it as unreachable, or a
  point listed as unreachable is hit,
- the points compiled into the testbenches and the table above differ,
- a shipped file is compiled by no testbench of the coverage list, or the
  exclusion list does not match the source,
- a test of the test list is neither in the coverage list nor in the table of
  tests left out below, or is in both.

To see what a few tests reach, ``dv/tests/run.py --verilator --only
<test>,<test>`` runs them on their seeds of the test list and prints their
merged summary, which is not checked against the target. A run that fails
writes no coverage data, so the summary states how many runs
contributed. The time limits of the test list are set for the simulator, and
a run under Verilator gets six times as long. Each testbench still stops at
its own cycle limit.

Each testbench is verilated once for all its runs, and its runs join the pool
of ``JOBS`` processes as soon as it is built. The C++ compile of a bench may
start up to ``JOBS`` compiler processes of its own, because the unit builds
are short and the runs of a top-level bench wait for its compile.
Verilator splits the generated code into small functions. The test sequence
of a top-level bench is one coroutine of about 300,000 lines, because
Verilator inlines every task it calls, and the runner compiles any generated
file over 100,000 lines without optimisation. It only runs between clock
waits, so this costs little run time. With Verilator's default optimisation
that file of the allocator bench took more than 11 minutes of compiler time,
where a file of 27,000 lines takes about 26 seconds at ``-Os`` and 8 seconds
without optimisation.

Loops of up to 72 passes are unrolled, where Verilator stops at 64 by
default. This makes the count of ones over each 66-bit block in the delimiter
search straight code. The search runs at all 132 offsets every cycle, and as a
loop it took about a sixth of the run time of a top-level test. On the burst
receiver's bench every line, branch and cover point was hit or missed as
without the unrolling, and only the raw counts of the loop's own lines
differed.

Lines that cannot be reached, or that have no meaning for coverage, are
listed in ``dv/tests/coverage_exclude.txt``, one line each with the line's
text and the reason. The summary gives the totals with and without the
exclusions. It reports an exclusion whose text no longer matches its line,
with the line where the text is now, and an excluded line that was hit. Only
these kinds of line are excluded:

- functions that run only at elaboration (constant tables, macro sizing),
- defaults of a ``case`` that lists every value of its selector.

Three behaviours of Verilator 5.052 matter here:

- It records no hits in a function whose ``case`` or ``if`` arms end in
  ``return``, although the function runs. Such lines in ``bat_regs``
  (``cfg_known``, ``cfg_word``, ``dba_cycle_clamp``), ``bat_stats_pkg``
  (``slow_fields``, ``bank_count``) and ``bat_us_sync_align``
  (``count_kind``) count as missed and are not excluded.
- ``$assertoff`` on one assertion also stops every cover property. A
  testbench that silences an RTL assertion must use
  ``$assertcontrol(4, 1, 1, 0, <assertion>)`` and ``$assertcontrol(3, 1, 1,
  0, <assertion>)`` to turn it off and on, which leave cover properties
  running.
- It inlines every task, and an automatic variable that a ``wait`` or event
  expression of the task reads is kept in one place for all callers. Forked
  processes that run such a task at once therefore share it. Before the
  exact-fit test stepped its ONUs in one loop, it forked one task per ONU that
  waited on its own ``llid``, and under Verilator each ONU checked the grants
  of the ONU forked last (a REPORT of 132 bytes where 84 were expected). The
  simulator keeps one copy per process, so the test passed there. A test must
  not fork a task that waits on its own automatic variables.

Coverage list
~~~~~~~~~~~~~

The coverage list runs each of the three top-level builds and the unit
testbenches that the figures need, mostly on one seed. We chose it from the
coverage data of each run of the whole test list under Verilator. Unit runs
were taken cheapest first for as long as each added a line, branch or cover
point. The top-level runs are those that hit a cover point that no unit run
hits (the last column of the cover point table), and at least one of each
build. A run was then dropped when the merged figures and cover points of the
others were the same without it. A test that is left out still runs on the
simulator in ``make test`` with all its seeds.

For the 1G path we added four runs. ``us1g_mac_overflow`` (4.8 s under
Verilator with coverage) is the only unit run that fills the 1G output FIFO,
and ``disc_rate_1g_unit`` (0.9 s) registers 1G ONUs in the discovery bench.
Only ``us1g_fec_miscorrect`` and ``top_1g_line_errors`` send an uncorrectable
1G codeword. The generator of the first did not finish its 10,000 codewords in
4 minutes, so the list takes the second, on the full build that
``top_1g_traffic`` already compiles. ``us1g_pcs_start`` (39.7 s) brings
``bat_us1g_pcs`` from 89.2% of its lines and 86.2% of its branches in
``us1g_pcs_timing`` alone to 93.4% and 92.2%, the most of the five 1G receiver
tests that we measured, and is in the list for that. The other 1G points are
hit by unit runs that the list already held (``us1g_pcs_timing``,
``us1g_fec_mixed``, ``us1g_mac_checks``, ``us_mac_smoke``, ``us_sync_smoke``).
``us1g_pcs_errprop`` (5.5 to 8.2 s under Verilator with coverage) joined
the list with the fix for /V/ in the parity of FEC frames.
``us1g_pcs_timing`` and ``us1g_pcs_start`` send no /V/ inside an FEC frame,
so they reach neither line of the delineation stage that marks such a frame
bad (one for the data, one for the parity), and this run reaches both.
``us_mac_code_runs`` (0.7 to 0.9 s a seed under Verilator with coverage) joined the list
with the count of 10G coding drops. It is the only run that hits
``c_code_count_three``. ``us_sync_cut_pair`` (about 7 s on
seed 1 under Verilator) joined it with the count of two cuts of one close,
as the only run that hits ``c_cut_pair``.

.. list-table::
   :header-rows: 1
   :widths: 34 8 12 12 14 20

   * - tests run under Verilator
     - runs
     - lines
     - branches
     - cover points
     - CPU time
   * - the coverage list, ``make coverage`` in the two-core CI timing run
     - 36
     - 97.9% (96.8%)
     - 98.1% (97.0%)
     - 184 of 185, the missing one unreachable
     - 28.1 minutes wall for the target with its builds at ``JOBS=2`` on two
       cores
   * - the coverage list before the reduced and allocator builds left it
       (with ``us1g_pcs_start`` and the fixed ``c_fec1g_frame_marked``)
     - 34
     - 97.8% (96.7%)
     - 98.0% (96.8%)
     - 182 of 183, the missing one unreachable
     - 31.1 minutes wall for the target with its builds at ``JOBS=4`` on a
       shared machine
   * - the coverage list, ``make coverage``, without ``us1g_pcs_start``
     - 33
     - 97.3% (96.2%)
     - 97.4% (96.3%)
     - 181 of 183, the missing ones unreachable and ``c_fec1g_frame_marked``
       (see its row)
     - 58.2 minutes wall for the target with its builds at ``JOBS=3`` on a
       shared machine
   * - every test of the test list on all its seeds, ``make coverage`` when
       it ran the whole list (RTL of release 1.0)
     - 220
     - 99.1% (97.5%)
     - 98.7% (97.0%)
     - 138 of 139
     - 284 minutes of runs, builds not counted

The figures are after the exclusions, with those before them in
parentheses. The first row is from the two-core CI timing run of the
present RTL, with ``us1g_pcs_errprop``, ``us_mac_code_runs`` and
``us_sync_cut_pair`` in the list, and every unit held to
the target at 93% or more of its lines and branches (``bat_us1g_pcs`` 93.9%
and 93.4%, ``bat_regs`` 93.7% and 93.0%). The CI run of release 1.1 gave
the same merged figures from 31 runs (``bat_us1g_pcs`` 93.7% and 93.2%). The
second
row is from a run of the same RTL with the list as it was before the runs of the reduced and allocator builds were
replaced by full-build runs (tests left out, below). That run failed the
target only because ``us1g_pcs_relock`` was not yet named in the table of
tests left out. The third row is from a run with the list as it then was,
without ``us1g_pcs_start``. That
run found
``bat_us1g_pcs`` at 89.5% of its lines and 88.3% of its branches, and its
data merged with the one ``us1g_pcs_start`` run gives 93.4% and 92.8%. Every
other unit held to the target was at 93% or more of both (``bat_regs`` 93.7%
and 93.0%, the rest 96.9% or more). The rest of this paragraph is of release 1.0. The
first row was then from the CI run of that RTL, and the
second from the last run of the whole list, before the schedule busy rule
and its tests, whose run time is the sum of the run times that the runner
reported. The point not hit in either row is the unreachable one. The left-out
tests add no cover point and at most 0.1% of the lines or of the branches.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - tests left out
     - reason
   * - ``top_ds_rst_midframe``, ``top_rst_apb``, ``top_lost_dereg``,
       ``top_wrap``, ``top_sched_busy``, ``dba_exact_fit``
     - They run the reduced and the allocator builds, each of which costs
       the coverage run a Verilator build of the whole design (about 20
       minutes of compile on two cores) for no line, branch or point of its
       own: the shipped files of both builds are all in the full build, and
       a merge of the coverage data of a run of the list without these six
       gave the same figures to 0.1% with every point hit except five, which
       ``full_rst_datapath``, ``full_rst_apb`` and ``full_1g_wrap`` hit on
       the full build. The reduced and allocator builds still run in
       ``make test``.
   * - ``dba_random_init``
     - It starts the allocator build from a random state, which reaches 3
       lines and 6 branches that the coverage list does not, and it runs for
       about 8 minutes under Verilator.
   * - ``top_ds_bcast``, ``top_ds_errors``, ``top_ds_throughput``,
       ``top_register``, ``top_timestamp``, ``top_traffic``,
       ``top_us_backpressure``, ``top_rst_datapath``, ``top_random_init``,
       ``top_dereg_inflight``, ``top_rtt_drift``, ``top_scale_128``,
       ``top_collision``, ``top_collision_in_burst``, ``top_deny``,
       ``top_apb_windows``, ``top_apb_cut``, ``top_idle_schedule``,
       ``top_min_overhead``, ``top_late_ebd``, ``top_lost_ebd``,
       ``top_ebd_tolerance``, ``top_rx_lead``, ``dba_efficiency``,
       ``dba_rates``, ``dba_many_llids``, ``dba_host_mix``, ``dba_polling``,
       ``dba_time_wrap``, ``dba_rst``, ``top_stats_snapshot``,
       ``top_stats_back_to_back``, ``top_stats_err_rate``, ``top_stats_rst``,
       ``top_stats_window_bound``, ``full_ds_bcast``, ``full_register``,
       ``full_traffic``, ``full_apb_windows``, ``full_apb_cut``,
       ``full_split_gate``, ``top_lead_floor``, ``top_short_window``
     - It runs on the simulator in ``make test``. The coverage list hits
       every cover point that it hits, and the figures with and without it
       are in the table above.
   * - ``full_reset_x``, ``ds_pcs_smoke``, ``grant_smoke``,
       ``grant_smoke_rinit``, ``grant_split``, ``regs_smoke``,
       ``stats_port_smoke``, ``stats_rate``, ``stats_repeat``,
       ``stats_snapshot``, ``stats_reset``, ``stats_rate_rinit``,
       ``ds_throughput``, ``ds_cw_boundary``, ``ds_idle_cross``,
       ``ds_decode``, ``ds_drops``, ``ds_rs_galois``, ``us_fec_correct``,
       ``us_fec_miscorrect``, ``us_fec_latency``, ``us_fec_backtoback``,
       ``us_fec_shortened``, ``us_fec_cut``, ``us_fec_reset``,
       ``us_fec_spacing``, ``us_sync_delim``, ``us_sync_tolerance``,
       ``us_sync_tight``, ``us_sync_windows``, ``us_sync_wrap``,
       ``us_sync_tol_wrap``, ``us_sync_cut``, ``us_sync_end_rules``,
       ``us_sync_end_threshold``, ``disc_smoke_rinit``,
       ``disc_quar_release``, ``dba_recip``, ``dba_midpass``, ``dba_reset``,
       ``dba_wrap``, ``dba_overload``, ``dba_latest``,
       ``dba_trim``
     - It adds no line, branch or cover point to the runs of the coverage
       list, on any of its seeds.
   * - ``ds_pcs_smoke_fv``, ``stats_repeat_fv``, ``stats_snapshot_fv``,
       ``stats_clear_fv``, ``stats_reset_fv``, ``ds_mac_smoke_fv``,
       ``disc_smoke_fv``, ``disc_smoke_fv_rinit``, ``disc_quar_release_fv``,
       ``disc_hold_timeout_fv``
     - It repeats the test of the same name without ``_fv`` with the formal
       checkers bound, which are not shipped RTL, and adds no line, branch or
       cover point.
   * - ``us_sync_wide_wrap``, ``us_sync_wide_tol_wrap``
     - They check the window arithmetic at the largest tolerance across the
       wrap. They were added after the coverage figures above and have not
       been measured against the coverage list.
   * - ``us_sync_end_rules_s13``, ``us_sync_end_rules_s18``,
       ``us_sync_end_rules_s19``, ``us_sync_end_rules_s24``,
       ``us_sync_end_rules_s29``
     - It runs ``us_sync_end_rules`` on further seeds, and what it adds to
       the runs of the coverage list has not been measured.
   * - ``ds_mac_mpcp_sample``
     - It is a unit bench of ``bat_ds_mac`` that runs on the simulator in
       ``make test``. The lines of the MPCP frame builder are reached by
       ``ds_mac_smoke`` in the coverage list, and what this test adds to
       the figures has not been measured.
   * - ``top_1g_fec_v``
     - It runs in 15 s under Verilator with coverage, on the full build that
       ``top_1g_traffic`` already compiles. Merged with the 1G runs of the
       coverage list (``top_1g_traffic``, ``top_1g_line_errors``,
       ``full_1g_wrap`` and the 1G unit runs, ``us1g_pcs_errprop``
       included), it added no line, branch or cover point of the 1G units.
       The 9 lines and 16 branches that it did add are MIB reads in
       ``bat_regs`` and ``bat_stats``, which the statistics runs of the list
       make as well. The merge with those runs has not been measured.
   * - ``model_selftest``
     - It checks the C reference model alone and compiles no RTL.
   * - ``top_code_marks``
     - It runs on the simulator in ``make test``. It came after the coverage
       list was chosen, and what it adds to the figures has not been
       measured.
   * - ``top_code_drop_burst``, ``dba_code_drop_burst``,
       ``top_code_drop_burst_min``
     - It came after the coverage list was chosen, and what it adds to the
       figures has not been measured.
   * - ``disc_largest``
     - It runs on the simulator in ``make test``. It came after the coverage
       list was chosen, and what it adds to the figures has not been
       measured.
   * - ``top_disc_en_toggle``, ``full_disc_en_toggle``
     - They run on the simulator in ``make test``. They came after the
       coverage list was chosen, and what they add to the figures has not
       been measured.
   * - ``top_disc_hold_max``, ``top_disc_hold_end``,
       ``top_disc_period_max``, ``dba_disc_hold_max``, ``dba_disc_hold_end``,
       ``dba_disc_period_max``, ``full_disc_hold_max``,
       ``full_disc_hold_end``, ``full_disc_period_max``,
       ``top_timeout_limits``, ``dba_poll_limits``, ``full_overhead_limits``,
       ``full_grant_limits``, ``full_lead_limits``
     - They run on the simulator in ``make test``. They came after the
       coverage list was chosen, and what they add to the figures has not
       been measured. The discovery unit's own tests of the hold and the
       period (``disc_hold_timeout``, ``disc_period``) are in the list.
   * - ``stats_port_1g``, ``regs_1g``, ``stats_lane1g_rate``,
       ``ds_mac_mpcp_1g``, ``grant_1g_place``, ``alloc_1g_mixed_dba``, ``dba_1g_clamp``, ``dba_1g_mixed``,
       ``dba_1g_sizing``, ``dba_1g_split``, ``dba_1g_trim``, ``disc_rate``,
       ``disc_rate_1g_unit_fv``, ``full_1g_ack``,
       ``full_1g_dereg``, ``full_1g_disc``, ``full_1g_disc_deny``,
       ``full_1g_gap``, ``full_1g_gap_max``, ``full_1g_mixed_dba``,
       ``stats_lane1g_clear``, ``stats_lane1g_repeat``,
       ``stats_lane1g_reset``, ``stats_lane1g_snapshot``,
       ``stats_lane1g_snapshot_fv``, ``stats_rate_1g``, ``top_1g_alternate``,
       ``top_1g_backpressure``, ``top_1g_context``, ``top_1g_discovery``,
       ``top_1g_fec_min``, ``top_1g_fec_mix``, ``top_1g_onu_requests``,
       ``top_1g_ranging``, ``top_1g_register``, ``top_1g_register_max``,
       ``top_1g_resets``, ``top_1g_switch_errors``, ``us1g_fec_budget``,
       ``us1g_fec_core_abort``, ``us1g_fec_core_backtoback``,
       ``us1g_fec_core_correct``, ``us1g_fec_core_miscorrect``,
       ``us1g_fec_core_reset``, ``us1g_fec_correct``,
       ``us1g_fec_miscorrect``, ``us1g_fec_reset``, ``us1g_mac_backtoback``,
       ``us1g_mac_mpcp``, ``us1g_mac_reset``,
       ``us1g_pcs_delimiters``, ``us1g_pcs_lock``, ``us1g_pcs_payload``,
       ``us1g_pcs_relock``, ``us1g_pcs_reset``, ``us1g_pcs_wrap``
     - It came with the 1.25 Gb/s path. It runs on the simulator in
       ``make test`` with all its seeds. Its coverage under Verilator has not
       been measured, and the coverage list reaches the 1G units through the
       unit runs listed for them and ``top_1g_traffic``.


Open gaps
---------

These are the lines and branches of the shipped RTL that no test reaches,
outside the exclusions and the functions above, with the stimulus that
would reach them. Every cover point but the unreachable one is hit.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - where
     - not reached
     - stimulus
   * - ``bat_ds_mac_ingress``, reset discard and unregistered drop
     - the branch for a frame whose first beat is also its last
     - a one-beat frame (14 to 16 bytes) as the first frame after the sweep,
       and one to an LLID that is not registered (``ds_drops``)
   * - ``bat_disc``, message decode
     - a REGISTER_REQ with the register flag, or an unknown flag, in a
       unicast window
     - an ONU that repeats its REGISTER_REQ in its own grant, and one with
       flags 0x05 (``disc_smoke``)
   * - ``bat_us_mac_rx``, preamble state
     - a terminate block right after a start at byte 4
     - a frame cut to its lane-4 start block (``us_mac_smoke`` faults)
   * - ``bat_us_mac_frame``, frame stage
     - a start block while a frame is open, and the length saturating at
       4,095 bytes
     - a frame whose terminate block is lost so that the next start falls
       inside it, and one of 520 data blocks with no terminate
       (``us_mac_smoke`` faults)
   * - ``bat_regs``, ``SYNC_TIME`` write
     - the clamp of a value below 5
     - a ``SYNC_TIME`` write of 0 to 4 (``regs_smoke``)
   * - ``bat_stats_group``, read age check
     - the saturation of the read age counter, which only a failed
       ``a_read_bound`` reaches
     - none, the counter could count without saturating
   * - ``bat_us_sync_search``, tolerance clamp
     - a BD_TOL above 8 at the unit's input (``bat_regs`` clamps the
       register, so only a unit test reaches it)
     - ``i_cfg.bd_tol`` of 9 to 15 in the burst receiver testbench
   * - ``bat_us_sync_win``, second window in the queue
     - a receiver reset for a window already popped, and a window taken
       while the first slot is busy. ``us_sync_tight`` reaches neither,
       because each pulse falls before its window is popped and each window
       has left the first slot before the next is popped.
     - windows whose ``LASER_ON``, ``SYNC_TIME`` and ``RX_RESET_LEAD``
       together are under 4 TQ plus ``WIN_TOL``, packed as close as
       placement allows
