Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it by reading and reported only faults they
could show. A second reading of the plan against the requirements added the
cases S1 to S6. Each row gives the failing case, its severity, the fix now in
the specification and the test or run that covers it. Where that test does not
exist yet the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - D1
     - A decoder at 16 symbols per cycle needs 16 cycles per codeword, but
       codewords arrive every 15.5 cycles, so a long burst falls behind
       without bound.
     - high
     - Two decoder lanes take codewords in turn, each with 31 cycles. A
       lane is free 17 cycles after a codeword's first pair. Cut or
       colliding bursts can bring codewords closer, and a codeword whose lane
       is still taken is marked bad and counted instead of decoded. The unit
       notes give the spacing that is always decoded in full.
     - ``us_fec_backtoback`` (200 codewords with errors, lane-busy
       assertion), ``us_fec_spacing``, ``us_fec_overlap``,
       ``top_collision_in_burst`` and ``top_deny``
   * - D2
     - Two alternating solvers get 31 cycles each, but 32 Berlekamp-Massey
       iterations at one per cycle take 32.
     - high
     - Each riBM solver retires two iterations per cycle.
     - ``us_fec_backtoback``
   * - R1
     - The codeword-phase mirror advanced on idle blocks that the PCS
       deletes. After 27 idle blocks it ran 4 ahead, P came out 4 short and
       the next /S/ left with a deficit, its timestamp 1.6 TQ off.
     - high
     - MAC Control mirrors the phase and the deletion deficit, and no /S/
       leaves with a deficit.
     - ``ds_idle_cross`` under the phase and deficit assertions, and
       ``make formal`` (PCS bound and MAC sideband rule proved by induction)
   * - R2
     - Grants sized from reported bytes alone never fit a frame plus the
       REPORT, and an idle LLID got too short a grant to report and timed
       out.
     - high
     - Every grant includes the 84-byte REPORT, and idle LLIDs get a
       polling grant.
     - ``dba_exact_fit`` (each grant against T(R) from the model, the
       frame in it) and ``dba_polling`` (T(0) polls of idle LLIDs)
   * - R3
     - RTT without Lds placed every burst Lds late.
     - high
     - RTT is referenced to the PMA pins and includes Lds; ranging reports
       RTT less 8 TQ.
     - ``top_register`` (RTT within 1 TQ of the model) and
       ``top_rtt_drift``
   * - R4
     - Separate guaranteed and excess grants doubled the burst overhead, and
       uncharged laser-off and guard made the schedule drift.
     - high
     - One grant per LLID per cycle, charged its whole footprint.
     - ``dba_efficiency`` and ``dba_rates`` (every grant between T(Gb) and
       T(Mb), footprints of a pass within the cycle)
   * - R5
     - Timestamp rounding lets a burst land 1.3 TQ from its expected time,
       and bursts with no slack lost their last codeword at the window end.
     - high
     - One 2 TQ tolerance for the delimiter and the window end, and
       laser-off plus guard at least twice it.
     - ``us_sync_tolerance`` (every block count mod 5, plus and minus the
       tolerance, one just past it)
   * - R6
     - A sweeper reading the last-seen RAM every cycle held PREADY low
       forever.
     - high
     - The sweeper takes one slot in four and every host window answers
       within a stated bound.
     - ``top_apb_windows`` (PREADY bound assertion under traffic),
       ``top_apb_cut``, ``regs_smoke``
   * - R7
     - After a datapath reset or a lost deregister, an LLID still held by an
       ONU was handed to another.
     - high
     - Discovery is held closed for the ONU timeout after reset, and
       quarantine lasts the larger of the schedule horizon and the ONU
       timeout.
     - ``top_rst_datapath``, ``top_lost_dereg`` and the registration
       model (``make model``)
   * - R8
     - An APB reset cleared the configuration under live traffic.
     - high
     - ``i_presetn`` resets only the APB protocol state.
     - ``top_rst_apb``
   * - R9
     - A 45-cycle decoder latency let a failed codeword's first blocks leave
       before the decision.
     - high
     - Fixed latency covering the whole Chien scan, corrections only on
       success.
     - ``us_fec_miscorrect`` (10,000 codewords of 17 to 24 errors)
   * - S1
     - A shortened codeword's first block moves within its symbol by
       (27 - k) mod 8 bits, which the decoder learns only at the end
       delimiter, so most shortened codewords would fail.
     - high
     - The first transmitted bit always starts a symbol. Pad bits follow the
       last data block and other missing data are whole leading zero
       symbols.
     - ``us_fec_shortened`` (every k from 1 to 27)
   * - S2
     - RTT measured only at registration lets fiber drift move bursts out of
       their windows until a healthy ONU times out.
     - high
     - Every REPORT's RTT is written to the RTT RAM.
     - ``top_rtt_drift``
   * - S3
     - One grant per LLID per cycle cannot fit 256 LLIDs in a 250 us cycle,
       and stopping when capacity runs out starves the same LLIDs every
       cycle.
     - high
     - The allocator serves as many LLIDs as fit, resumes at the first one
       left out, carries its guaranteed credit and bounds the wait below the
       MPCP timeout.
     - ``dba_many_llids`` (256 LLIDs in a 250 us cycle, longest wait
       against half of ``ONU_TIMEOUT``)
   * - S4
     - Windows placed outside the allocator advance the schedule pointer
       without being charged, so it drifts ahead without bound.
     - high
     - A pass's capacity is the cycle less what the schedule holds beyond
       the earliest arrival ``H0``, which is every window placed by others
       since the last pass plus any excess carried.
     - ``dba_host_mix`` (schedule horizon and window reach against the
       bound, with host grants every cycle)
   * - S5
     - A schedule pointer left idle for 34 s looks like a future time under
       signed comparison and pushes the next window 28 s out.
     - high
     - The pointer is moved up to ``localTime`` whenever it falls behind.
     - ``grant_smoke`` (40 s case) and ``top_idle_schedule``
   * - S6
     - A datapath reset in the middle of a broadcast frame makes the MAC
       send the rest of the frame as a new, valid frame.
     - high
     - After the sweep, input beats are discarded and counted through the
       first TLAST. The client discards an upstream frame left open by a
       reset.
     - ``top_ds_rst_midframe`` and ``ds_drops``

The allocator and the per-LLID statistics were specified later and reviewed
the same way before their RTL was final, by a reviewer who read only the
requirements, the plan and the specification. Its findings are the rows A1
to A12 below.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - A REPORT used up by its grant: the REPORT of a grant's burst arrives a
       whole horizon after the pass that placed it, so at 250 us with 16
       LLIDs at 20 km, 14 LLIDs had no fresh REPORT every other pass and got
       half their guaranteed rate with no overload shown.
     - high
     - Every pass takes the latest REPORT of each LLID; a REPORT is not used
       up.
     - ``dba_latest`` (the same REPORT granted in every pass) and
       ``dba_rates``
   * - A2
     - H0 left out the pass's own latency, so the first requests of a pass
       landed after next_free and left up to 440 TQ idle every other cycle.
     - medium
     - H0 includes the 4,096-cycle request bound (3,277 TQ).
     - ``dba_efficiency``
   * - A3
     - The maximum rate in 16-byte units capped every grant at 30,186 TQ, so
       one LLID could use under half of a 2 ms cycle and the grant split
       could never happen.
     - medium
     - Rates are in 128-byte units; the split is reachable and its byte
       shortfall is stated.
     - ``dba_split``
   * - A4
     - A REPORT left from a deregistered LLID was used for the LLID's next
       owner.
     - medium
     - The REPORT of an LLID that is not REGISTERED at a boundary becomes
       zero.
     - ``dba_latest``
   * - A5
     - A poll threshold above the 16-bit stamp range, or a timeout above
       discovery's clamp, meant an idle LLID was never polled again.
     - medium
     - The threshold is the smaller of ``DBA_POLL >> 11`` and the clamped
       timeout ``>> 13``, at most 16,382.
     - ``dba_poll_clamp``
   * - A6
     - A first LLID whose guaranteed part exceeded the capacity was trimmed
       every pass with no overload shown.
     - medium
     - A trimmed first LLID sets OVERLOAD and the interrupt.
     - ``dba_trim``
   * - A7
     - The placement rule, source priority, boundary times and reset state
       were only in the unit notes, so a grant could not be predicted from
       the ports.
     - medium
     - They are stated once in the interface specification (Allocation).
     - ``dba_random`` (model written from the interface specification)
   * - A8
     - The count cycle of a downstream frame was given as 12 cycles before
       its last block at the PMA, which holds only without parity inside the
       frame, and the count came 2 to 4 cycles before the /T/ block left the
       MAC because the FCS and /T/ can spill through the lane rotation.
     - medium
     - The frame is counted in the cycle its /T/ or error block leaves the
       MAC, Lds plus 2 cycles for every parity group in the frame before
       that block is at ``o_pma_tx_data``.
     - ``ds_throughput``, ``ds_drops`` (count cycle, link and bytes of every
       client frame against its terminating block on the line)
   * - A9
     - A snapshot written during the sweep had two contradicting timings.
     - medium
     - A statistics command during the sweep completes with PSLVERR.
     - ``regs_smoke`` (statistics commands during the sweep)
   * - A10
     - An LLID_CFG write cut short by ``i_presetn`` could reach the table and
       not the allocator.
     - medium
     - The allocator gets a pulse whenever the window writes the table.
     - ``regs_smoke`` (a cut LLID_CFG write reaches the allocator)
   * - A11
     - The ``DBA_CYCLE`` clamp could be read on the field or the whole word.
     - low
     - The clamp applies to the written 32-bit value after its byte strobes.
     - ``regs_smoke``
   * - A12
     - The pass length and horizon bounds failed when host windows filled the
       arrival list or discovery took more than a cycle.
     - low
     - Both bounds are stated with their conditions, and ``DISC_PERIOD`` has
       a stated minimum.
     - ``dba_host_mix``

The decoder's lane rule, in an earlier form in which the newest codeword took
the lane and the previous one was dropped, was reviewed the same way from the
specification alone. Its findings were checked against the present rule and
are the rows L1 to L5.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - A lane taken again 17 cycles after its previous codeword gets the new
       verdict and corrections while the previous codeword's data blocks
       still leave, so a block could take another codeword's results.
     - high
     - The unit notes state how long a lane holds each verdict and
       correction group. The last data block is read 3 cycles before the
       next verdict, and each group is rewritten one cycle after its last
       reader. The RTL already kept to this, and nothing was changed.
     - ``us_fec_spacing`` (lane reused at exactly 17 cycles, errors in the
       last 8 data blocks, next codeword corrected or failed); a fault that
       let a block read a group in its rewrite cycle made it fail
   * - L2
     - Which blocks of a discovery burst survive a delimiter inside it was
       not defined for a block that overlaps the new delimiter.
     - medium
     - The burst receiver's notes give the rule by the word that carries
       the delimiter's first bit, read from the RTL.
     - ``us_sync_windows`` checks the end within a range only; the exact
       rule has no test yet
   * - L3
     - Blocks in the delay RAM at a reset could leave after it, or flags
       could come from power-up RAM contents.
     - medium
     - The output stays empty for 54 cycles after the reset, and an empty
       slot's flags are forced low.
     - ``us_fec_reset`` (random initial state of the decoder)
   * - L4
     - An unfinished codeword keeps its lane for 17 cycles and can leave a
       later intact codeword undecoded.
     - medium
     - None. Freeing the lane at the burst end would need a second verdict
       entry and correction store in every lane, because the first block is
       stored before the cut is known. The cost is stated in the unit notes.
     - ``us_fec_overlap`` (cut codewords of 3, 4 and 8 blocks followed by
       intact ones)
   * - L5
     - A verifier could not predict from the ports whether a codeword of a
       cut or colliding burst is decoded or marked.
     - medium
     - The interface specification gives the spacing decoded in full in
       line blocks and refers closer codewords to the lane rule.
     - ``top_collision_in_burst`` and ``top_deny``

Two faults of the grant placement were found after its RTL was written. Their
fixes changed the specification and are the rows G1 and G2. That change was
then reviewed the same way from the specification alone, and its findings are
the rows G3 to G8.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - The allocator splits a grant above 65,535 TQ into two requests, the
       first with ``last`` clear. A discovery or REGISTER_ACK request taken
       between them, or 8 cycles with no request while the list was full,
       closed the GATE group, so the halves went out in two GATEs.
     - medium
     - A GATE group is served alone until it closes. A group's first request
       waits for list room for 4 windows and GATE FIFO room for one, its
       other grants reuse its RTT read, and an allocator group closes only
       when the allocator stops offering. Other sources wait at most 24
       cycles, and an assertion checks it.
     - ``grant_split`` (split pair against discovery and REGISTER_ACK
       requests before, between and after the halves, with a full list and
       more than 8 cycles between the halves), ``full_split_gate``
   * - G2
     - With ``LASER_ON + SYNC_TIME + LASER_OFF + GUARD`` below
       ``WIN_TOL + 4`` TQ (for example 0, 5, 0, 0 with ``WIN_TOL`` 2), the
       codewords of neighbouring bursts came closer than the decoder's lanes
       allow and were marked instead of decoded. Nothing held the host to
       the rule.
     - medium
     - The placement leaves ``G = max(LASER_OFF + GUARD,
       WIN_TOL + 4 - LASER_ON - SYNC_TIME)`` after every window, from a
       registered value that cannot underflow.
     - ``grant_gap`` (register settings below and above the rule, the
       spacing of every pair of listed windows), ``top_min_overhead``
   * - G3
     - With ``SYNC_TIME`` 5 and the other overheads zero, the decoder term
       of G2 wins only below ``WIN_TOL - 1`` and then gives ``G`` below
       ``2 WIN_TOL``. With ``WIN_TOL`` 2, ``G`` was 1 TQ, and a burst 2 TQ
       late ran into the next one 2 TQ early.
     - high
     - ``G`` also covers ``2 WIN_TOL``.
     - ``grant_gap`` (every pair of windows of one setting at least
       ``2 WIN_TOL`` apart, ``WIN_TOL`` 0 to 255)
   * - G4
     - With the G3 setting and ``RX_RESET_LEAD`` 16, one-codeword windows at
       200, 209 and 218 TQ put the pulse of the third at 202 TQ (cycle 253),
       before the first burst's hold starts in cycle 262, so it ran across
       that burst's delimiter and codeword.
     - high
     - ``G`` also covers ``RX_RESET_LEAD + WIN_TOL + 7``, so a pulse comes
       due after the previous burst's hold. ``RX_RESET_LEAD`` must be at
       least ``WIN_TOL + 7`` for the pulse to end before its own burst. That
       was a host rule at first, and bat_regs now passes the larger of the
       two as ``LEAD`` (rows T1 to T6).
     - ``grant_gap`` (each window's pulse against the previous burst's hold
       on all four cycle phases, ``RX_RESET_LEAD`` 0 to 65,535),
       ``regs_smoke`` and ``top_rx_lead`` (``LEAD``)
   * - G5
     - The horizon bound added ``G - OG`` only for the allocator's windows.
       With ``G`` 100 and ``OG`` 0, 500 host grants of 1 TQ take 50,500 TQ
       of schedule, not 500.
     - medium
     - Every other source's window counts as its length plus ``G``, and the
       least ``DISC_PERIOD`` is ``DISC_LEN + 12512 + G``.
     - specification text
   * - G6
     - The burst receiver reads ``WIN_TOL`` live, so a raised ``WIN_TOL``
       widens windows already listed under the old gap until they overlap or
       crowd the decoder. ``RX_RESET_LEAD`` is read the same way.
     - medium
     - The gap and non-overlap guarantees hold for windows placed after the
       write, and the host raises either register only while no window is
       listed. The list entry is unchanged.
     - specification text
   * - G7
     - Three one-codeword bursts were named the tightest case for the
       decoder, but a first burst of 82 data blocks (100 blocks, exactly
       40 TQ) ending on a codeword of ``k = 1`` brings two codewords two
       places apart to 2,277 line bits (34.5 blocks) at the least overhead
       the G2 rule allowed.
     - low
     - The unit notes give this case, which still meets the decoder's 34
       blocks. The gap of G3 and G4 leaves more room than that.
     - ``grant_gap`` (codeword spacing over every three consecutive windows
       of one setting, with this window sequence in each setting), and
       ``top_min_overhead`` (82-block bursts ending on a one-block codeword
       between short ones)
   * - G8
     - "A request with ``last`` clear is taken only while the list has room
       for 4 windows" also read on requests that join a group, and did not
       say whether lower sources are served while such a request waits.
     - low
     - The rule names a request that opens a group. No lower source is
       served while it waits, and only a higher source can take room then.
     - ``grant_split`` (a host single held while the allocator's first half
       waits at a list with 2 or 3 free entries)

The burst end rule of the burst receiver, for late and lost end delimiters,
was reviewed the same way from the specification alone, and gave the rows E1
to E4.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - A 27-block last codeword loses its end delimiter and the limit falls
       in its fourth parity block. No N is found, and the cut ended on the
       27th data block, so a complete codeword was dropped and marked.
     - high
     - A cut or a truncation whose latest kept block is at position 30 ends
       there and keeps the whole codeword. Only positions 27 to 29 are
       left out.
     - ``us_sync_lost_ebd`` (limit on the first and last bit of the fourth
       parity block, one to three codewords), ``us_sync_end_rules``
       (truncation keeping blocks up to position 30)
   * - E2
     - An error-free burst with a data block within ``BD_TOL`` of the end
       delimiter in its payload ends there, because the rule checked nothing
       before N. The four blocks before it fail as parity and the rest of
       the burst is lost, at about 6.5 x 10^-9 of codewords at ``BD_TOL`` 8.
     - medium
     - The full ``BD_TOL`` is given only when the sync headers of P0 to P3
       are within one bit error of the parity headers, and otherwise the end
       delimiter must be within ``min(BD_TOL, 2)``. The residual rates are
       stated in the interface specification. Position 0 after a full
       codeword later got ``min(BD_TOL, 3)`` (rows T1 to T5).
     - ``us_sync_end_rules`` (data blocks at ``BD_TOL``, 3 and 2 errors;
       end delimiters at ``BD_TOL`` after zero, one and two header errors)
   * - E3
     - The lost end delimiter rule read as if a 27-block last codeword needed
       its parity headers.
     - low
     - The sentence names last codewords of 1 to 26 data blocks.
     - ``us_sync_lost_ebd``
   * - E4
     - A discovery burst that lost its end delimiter stayed open to the
       discovery limit after its parity headers, so a later burst of another
       ONU in the window, not overlapping it, counted a collision.
     - low
     - A discovery burst ends at N after parity headers and counts a cut
       there. Unicast bursts still stay open to their limit.
     - ``us_sync_end_rules`` (three bursts in one discovery window, and
       header ends before, on and past the limit with the next receiver reset
       waiting)

Two later changes, the end delimiter threshold at codeword position 0 and the
receiver reset lead in use (``LEAD``), were reviewed the same way from the
specification alone, and gave the rows T1 to T6. ``LEAD`` replaces the host
rule of row G4.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - At ``BD_TOL`` 8 an end delimiter with 8 errors after a full last
       codeword is now missed, but the test plan still expected end
       delimiters at ``BD_TOL`` to be taken after a full codeword, and the
       pair at 3 and 4 errors at position 0 was not planned.
     - medium
     - The plan has position-0 end delimiters at ``min(BD_TOL, 3)`` and one
       more error at ``BD_TOL`` 8, 4, 3 and 2, and ``LEAD`` cases at the
       register boundary.
     - ``us_sync_end_threshold``, ``us_sync_end_rules``,
       ``top_ebd_tolerance``, ``top_rx_lead``, ``regs_smoke``
   * - T2
     - A 27-block burst whose end delimiter has 4 errors at ``BD_TOL`` 8 now
       runs to its limit (6.9 x 10^-7 of such bursts at a bit error ratio of
       10^-3). It counts a cut, and the end delimiter with a quiet line after
       it decodes as a correctable codeword, so "they normally fail" was
       wrong.
     - medium
     - The specification states the counts. Nothing of the burst is lost
       and the next window is unaffected. Confirming the end from the next
       codeword's parity headers was not taken, because it would hold a
       whole codeword back in the receiver to correct counts only.
     - ``us_sync_end_threshold`` and ``top_ebd_tolerance`` (one error past
       the threshold at position 0)
   * - T3
     - With ``LEAD`` the last term of ``G`` is at least ``2 WIN_TOL + 14``,
       so ``2 WIN_TOL`` and the decoder's term can no longer be the largest
       at the top, which ``grant_gap`` asked for.
     - medium
     - The unit notes state the bound. ``grant_gap`` sets each term
       largest at ``bat_grant``'s own inputs, which take ``LEAD`` as given.
     - ``grant_gap``
   * - T4
     - ``BD_TOL`` read as the tolerance of every delimiter, while an end
       delimiter after a full codeword is taken only within 3 errors.
     - medium
     - ``BD_TOL`` is named as the burst delimiter's tolerance, and the end
       delimiter points to its own threshold.
     - text only
   * - T5
     - Figures and words: 7.2 x 10^-7 was the leading term only, the
       threshold of 3 holds only from ``BD_TOL`` 3 up, and a read returns
       the stored value, not the value written.
     - low
     - 6.9 x 10^-7, ``min(BD_TOL, 3)`` and "stored" in the text.
     - text only
   * - T6
     - With ``GATE_LEAD`` 0 and ``WIN_TOL`` 255 a discovery window on an idle
       schedule is placed 200 TQ ahead, so its pulse, due ``LEAD`` ahead of
       the window start, is already past and cannot end before the earliest
       arrival.
     - low
     - The claim holds when a window is placed at least ``LEAD`` ahead,
       always when ``GATE_LEAD + 200`` is at least ``LEAD``. The reset
       ``GATE_LEAD`` of 625 TQ meets it for every ``WIN_TOL`` while
       ``RX_RESET_LEAD`` is at most 825 TQ. Not enforced.
     - no test

Two host rules left by the first release were then replaced by rules that
hold at every register setting: the rule of row G6 on raising ``WIN_TOL``
and ``RX_RESET_LEAD``, and the lead of row T6 that placement left to
``GATE_LEAD``. The cases below were worked through while the new rules were
written, from the RTL's pipeline. Each was fixed in the specification
first, and the RTL and the tests named below followed.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T7
     - With the reset values, a window of 2,000 TQ already popped by the
       burst receiver and ``WIN_TOL`` then raised from 2 to 40 (``LEAD``
       47). The list is empty, so the host rule allowed it, but the next
       window is placed 36 TQ after the open one's end. It can arrive 4 TQ
       before the open window's end, 6 TQ before its limit, and its pulse
       comes due 11 TQ before that window's end and is held off past its
       own earliest arrival.
     - medium
     - A raise is refused with PSLVERR while the schedule is busy, and a
       window counts until the burst receiver closes it, 4 cycles after
       ``localTime`` passes its end plus ``WIN_TOL``. ``STATUS.SCHED_BUSY``
       shows the state.
     - ``grant_hold`` (a raise in the last cycle the burst receiver holds a
       window, refused, and one cycle later, taken) and ``top_sched_busy``
       (a raise with a window listed, refused and read back unchanged)
   * - T8
     - A request taken before the setup cycle of a raise is placed with the
       gap of the old values, and appended and popped after the write. A
       request offered in the setup cycle can still be taken in it, and
       requests taken in the two cycles after it use the configuration of
       the cycle before, which the write changes only at the end of its
       completing cycle. A raise in the cycle of the first append is the
       same case.
     - medium
     - The schedule is busy from the first cycle a request is offered,
       through placement and the list. A raise that is taken stops
       placement for the two cycles after its setup cycle, so the first
       request taken after it sees the new values. The hold can never meet
       an open GATE group.
     - ``top_sched_busy`` (a host grant, then a raise, refused; a raise,
       then host grants, placed by the new gap and pulse rule),
       ``grant_hold`` (a request first offered in the setup cycle and one
       cycle later, taken 3 cycles after the setup cycle with the new
       values; an append in the setup cycle) and ``regs_smoke``
   * - T9
     - If a cancelled window did not count, a cancelled 10 TQ host window
       and the next window, 46 TQ apart with the reset values, would have
       overlapping delimiter zones after ``WIN_TOL`` is raised to 40, and a
       delimiter of the second ONU landing early would be matched to the
       cancelled window and counted as unexpected.
     - medium
     - Every window counts, cancelled or not, unicast or discovery,
       whatever its LLID and that LLID's state. Host grant requests waiting
       in the FIFO count too, because the first of them is offered.
     - ``grant_hold``, whose busy state is checked every cycle against
       offered requests and list credits with a fifth of the GATEs
       cancelled
   * - T10
     - Refusing every write while the schedule is busy would stop the host
       from narrowing ``WIN_TOL`` in service, and an ``RX_RESET_LEAD``
       write below ``WIN_TOL + 7`` would be refused though ``LEAD`` does
       not move.
     - low
     - Only raises are refused. A lower value narrows the zones and delays
       the pulses, which the gaps formed with the larger value cover, and
       which listed windows take it is left free. An ``RX_RESET_LEAD``
       value up to ``LEAD`` is not a raise.
     - ``regs_smoke`` (lower, equal and strobed writes while busy) and
       ``top_sched_busy`` (lower writes with a window listed, its burst
       received clean)
   * - T11
     - With ``GATE_LEAD`` 0, ``WIN_TOL`` 255 and ``RX_RESET_LEAD`` 0
       (``LEAD`` 262), a discovery window on an idle schedule is placed
       200 TQ after ``now``, so its pulse is due 62 TQ before ``now``. The
       window reaches the burst receiver 7 cycles after the request is
       taken, and the pulse ends about 67 TQ after the earliest arrival. A
       unicast window with an RTT of 8 TQ is the same case, its pulse
       ending about 59 TQ after the earliest arrival.
     - low
     - Placement adds the term ``now + LEAD + 6``, from the 7 cycles
       between the cycle of ``now`` and the first cycle in which the pulse
       can rise. It costs ``max(0, LEAD + 6 - GATE_LEAD - RTT - 200)`` TQ,
       nothing with the reset values and 68 TQ for that discovery window.
       ``H0`` takes the same term, so the allocator's capacity and horizon
       bound stay exact. This closes row T6.
     - ``top_lead_floor`` (``GATE_LEAD`` 0 and ``WIN_TOL`` 255 with
       ``RX_RESET_LEAD`` 0 and 300, a discovery window and a unicast window
       of an ONU at 0 m, each pulse rising when due and ending no later
       than its earliest arrival) and ``grant_hold`` (placed ``LEAD + 6``
       after ``now``)

A review of these rules, worked the same way from the RTL's pipeline, then
found three more faults.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T12
     - A unicast window shorter than its burst overhead (HGRANT and
       ``ACK_LEN`` have no minimum) was popped from its expected
       delimiter, after its end, so the next window became the head too
       late. With the reset values and an idle schedule, a host GATE of
       50 TQ then 2,000 TQ for one LLID places the first window at ``A``
       (delimiter expected at ``A + 82``) and the second at ``A + 86``,
       pulse due at ``A + 70``. The first is popped about 6 cycles after
       ``localTime`` reaches ``A + 76``, and the second's pulse rises at
       about ``A + 85``, ending about 7 TQ after its earliest arrival. With
       ``SYNC_TIME`` 200 and ``ACK_LEN`` 100 every REGISTER_ACK window
       delays the next pulse by about 115 TQ. The short window was also
       held, and ``STATUS.SCHED_BUSY`` kept high, past its end plus
       ``WIN_TOL``.
     - medium
     - bat_us_sync pops a unicast window from the earlier of its expected
       delimiter and its end. This is one compare in the pop timing, where
       adding ``max(length, LASER_ON + SYNC_TIME)`` to ``next_free`` would
       change placement, ``H0`` and the allocator's bounds. It holds at
       every setting, because the next window's head is shown less than
       5 TQ after ``localTime`` reaches that time less ``WIN_TOL``, while
       the gap puts its pulse due at least ``WIN_TOL + 7`` after the end.
       A discovery window was already popped from its start. A short
       window now closes at its end plus ``WIN_TOL``, as the
       ``SCHED_BUSY`` rule states.
     - ``top_short_window``
   * - T13
     - The text said every pulse ends before its window's earliest
       arrival, but with ``LEAD`` at ``WIN_TOL + 7`` a pulse whose first
       cycle has ``localTime`` 3/5 TQ past its due time ends exactly at
       ``start - WIN_TOL``.
     - low
     - "No later than" in the register notes and the bat_grant notes.
     - text only
   * - T14
     - The example of a window placed 36 TQ after the end of one still
       open said it could arrive 4 TQ before that one's limit. With
       ``WIN_TOL`` 40 it arrives 4 TQ before the end, which is 6 TQ before
       the limit of ``end + 2``.
     - low
     - The example and row T7 give both figures.
     - text only

The 1.25 Gb/s upstream path was reviewed the same way from the requirements,
the plan and the released specification, and gave the rows M1 to M5. The
rows M6 to M8 were found while the path's specification was written. The
tests named in these rows came with the path's RTL.

The control plane for upstream at 1.25 Gb/s was specified from the plan's
section on mixed-rate upstream. Faults of that plan found while it was
written out are the rows C1 to C6 below. Their tests came with the 1G
path.

The merged specification of both halves was then reviewed by one reviewer
working concrete cases, which gave the rows M9 to M18. Where the fix taken
differs from the one suggested, the row says why. Their tests came with the
1G path.

The rows M19 to M24 were found while the units were built. The first designs
of ``bat_us1g_pcs`` and of the 1G decoder core, and a unit testbench of
``bat_us1g_fec`` written from the specification alone, showed where the
notes were wrong or open. Only the cases that changed a rule are listed
here. The other questions were settled in the text.

A fresh review of those rows and the notes, working cases through them,
gave the rows M25 to M30. Where the fix taken differs from the one
suggested, the row says why, and where it replaces the rule of an earlier
row, both rows say so.

A further review worked cases through the rows M25 to M30 and gave the rows
M31 to M34, recorded in the same way. A review of the notes of
``bat_us1g_mac`` gave the rows M35 to M38. A review of the notes added while the 1G
units were built and joined at the top gave the rows M39 to M44. A review
of the relock after lost lock (row M39) and of the cycle in which an MPCP
frame samples its configuration gave the rows M45 to M49. A review of the
hold budget that the units now share in the layout constraints, and of the
fix that marks a 1G FEC frame bad for a /V/ in its parity, gave the rows M50
and M51. A review of the later change that cuts the hold check on paths
straight through a unit and gives the resets the block's budget gave the rows
M52 and M53. A review of the fix that bounds the discovery hold after reset
by the timeout that discovery applies, and times discovery windows by an
unsigned compare of the time since the last request with ``DISC_PERIOD``,
gave the rows M54 to M59. A review of the change that brings the 10G coding
drops of a cycle to ``US_CODE_DROP`` as one count gave the rows M60 and M61.
Three reviews of the count of two discovery bursts that one window close
cuts gave the rows M62 to M66.

.. list-table::
   :header-rows: 1
   :widths: 5 38 7 28 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - Back-to-back 64-byte FEC frames bring one codeword every 63.75
       cycles (102 code-groups each), but the solver was budgeted at 80
       cycles a codeword from the 255-byte case. It fell 16 cycles behind
       per frame and the buffer overflowed after about 250 frames, well
       inside one 1G grant of a 1 ms cycle.
     - high
     - Each solver stage takes at most 48 cycles a codeword. The codeword
       queue (8), frame queue (32), correction store (16) and frame buffer
       (4,096 bytes) are sized for a 2,000-byte FEC frame followed by
       minimum frames, with the arithmetic in the unit notes.
     - ``top_1g_fec_min`` (back-to-back 64-byte FEC frames
       filling two back-to-back grants of 65,535 TQ, since a grant length
       is 16 bits), ``top_1g_fec_mix`` (a 2,000-byte FEC frame
       followed by minimum frames), each with no frame lost, and
       ``us1g_fec_budget`` with the bound assertions
   * - M2
     - The 1G path was armed once per window, but a frame leaves the
       store-and-forward buffer up to 1,100 cycles after its last
       byte, after the next 1G window has armed the path. The REPORT at
       the end of one window was checked against the next window's LLID and
       dropped.
     - high
     - Every frame carries its context (LLID, discovery flag, start
       arrival time, FEC flag) through the buffer, and the LLID state and
       PCS errors are applied before it. Nothing after ``bat_us1g_pcs``
       reads an armed window.
     - ``top_1g_context`` (two 1G windows of different
       LLIDs at the least gap, the first ending in a 2,000-byte FEC frame
       and its REPORT, the second a discovery window, every frame under its
       own LLID and the REPORT's RTT checked)
   * - M3
     - One REGISTER_ACK grant length served both rates. A 1G REGISTER_ACK
       and REPORT take 84 TQ of frames without FEC and 102 with it, against
       11 TQ at 10G, so with the reset length a 1G ONU never completed
       registration and was deregistered again and again.
     - high
     - The ACK grant is sized per rate from that rate's overheads and the
       exact line time of the two frames, with FEC when the REGISTER asked
       for it.
     - ``top_1g_register`` (with and without FEC, at the
       reset values and at the largest 1G overheads, each registering in
       one discovery cycle)
   * - M4
     - A 1G burst has no end delimiter. After a single ONU's REGISTER_REQ
       the still locked receiver read the dark line for the rest of the
       discovery window as code violations and lock loss, and counted
       collisions that never happened.
     - medium
     - The burst ends when lock is lost or signal detect falls, and only
       events inside an open frame, or signal detect that falls with no
       start found (row M17), count a collision. The strike rule of row M6
       now decides lock loss.
     - ``top_1g_discovery`` (one ONU, two ONUs apart at
       different bit phases with no collision, two overlapping ONUs with
       one)
   * - M5
     - The 1G miscorrection figure was copied from 10G as none in 10,000
       codewords of 9 to 12 errors. A correct RS(255,239) decoder
       miscorrects about 2 x 10^-5 of those, so about one seed in five
       would fail a correct design.
     - medium
     - The 10,000 codewords are checked one by one against the reference
       decoder's verdict and correction.
     - ``us1g_fec_miscorrect`` (10,000 codewords of 9 to
       12 errors compared codeword by codeword with galois)
   * - M6
     - The plan ended a 1G burst at the first invalid code-group outside a
       frame. One line bit error in a gap then lost every later frame of
       the burst. About 1% of 12-code-group gaps are hit at a bit error
       ratio of 10^-4, and at 10^-6 about a fifth of 2 ms bursts of minimum
       frames still lose their tail.
     - high
     - Lock is lost at the fourth strike, each invalid code-group adding
       one and each run of four valid code-groups taking one away, and a
       burst ends at lock loss or signal detect. Starts are 50-UI patterns
       (row M13), so the noise before lock loss opens no frame.
     - ``us1g_pcs_lock`` (single errors at every gap
       position, three strikes recovering, the fourth losing lock, noise
       after a burst) and ``top_1g_line_errors`` (FEC bursts at a bit error
       ratio of 10^-4 with every frame delivered)
   * - M7
     - The plan delimited FEC frames with single code-groups. One bit error
       in the start or in the code-group that ends the data lost a frame
       that the code could have corrected, about 2 x 10^-3 of frames at a
       bit error ratio of 10^-4.
     - medium
     - The FEC start is found from 50 UI within 3 bit errors, the end of
       the data from the 20 UI of its /T/ /R/ pair within 1 bit error (row
       M11), and the frame end by counting ``16 n`` parity bytes.
     - ``us1g_pcs_delimiters`` (FEC start with 0 to 4 bit
       errors, end of data with /T/, /R/ or both hit, a plain start 7 bit
       errors away)
   * - M8
     - The plan merged the 1G statistics events through small FIFOs on the
       grounds that the two rates sum to well under the update rate. That
       holds for the slow lanes, but the 10G coding lane and its port event
       can pulse every cycle, so the rates alone bound no FIFO for 1G
       coding drops.
     - low
     - No 1G event waits for the 10G path. Its port event is counted at
       once through a second event vector that the port counters add, and
       its link event goes on a lane of its own (row C6), at most once in 8
       cycles, with coding drops of one link joined (row M10).
     - ``top_1g_switch_errors`` (a 10G burst of coding
       errors followed at the least gap by a 1G burst of errored frames,
       every drop counted on the port and on its link)
   * - C1
     - A 1G LLID with the largest maximum rate reports 4,194,176 bytes or
       more. Its footprint ``F1(q)`` is then up to 2,260,975 TQ, eight times
       the 10G figure for the same bytes, and wraps in the allocator's
       19-bit footprint and excess fields, so its excess share and the
       capacity charged come out wrong.
     - high
     - The allocator holds ``F1`` at ``2^19 - 1``. That is more than twice
       the longest cycle, so every grant equals that of the exact sum.
     - ``dba_1g_mixed`` (largest maximum rate and 1G overheads)
   * - C2
     - A 1G REGISTER_ACK queues behind the previous 1G window's frames in
       the store-and-forward path and reaches ``bat_disc`` up to about
       1,100 cycles (880 TQ) after its last code-group. The missing-ACK
       deadline of 1,000 TQ after the window end then leaves about 100 TQ
       for the merge with the 10G path and the message queue, a margin that
       rests on an estimate, and a late ACK deregisters a good ONU.
     - medium
     - The deadline of a 1G LLID's REGISTER_ACK window is its end plus
       3,000 TQ.
     - ``full_1g_ack`` (ACK window right after a 2,000-byte FEC frame and
       minimum frames), ``disc_rate``
   * - C3
     - The 10G REGISTER_ACK grant was ``ACK_LEN`` alone. With ``SYNC_TIME``
       raised above 57 TQ and ``ACK_LEN`` at 100, the REGISTER_ACK and
       REPORT no longer fit, and every 10G ONU is deregistered again and
       again, as a 1G ONU was with one ACK length for both rates.
     - medium
     - The grant is ``max(ACK_LEN, LASER_ON + SYNC_TIME + 11)`` at 10G and
       ``max(ACK_LEN, LASER_ON_1G + SYNC_TIME_1G + R1)`` at 1G. With the
       reset values the 10G grant is 100 TQ as in release 1.0.
     - ``full_1g_ack``, ``disc_rate``
   * - C4
     - A 1G burst ends when signal detect falls, which comes after the
       ONU's laser-off time and the receiver's own delay. A hold that lasts
       until then runs past the 7 cycles after the limit that the gap's
       last term allows, so the next window's receiver reset and rate change
       are held off into its burst, which is then lost.
     - high
     - The gap rests on a stated rule of the 1G receiver: whatever ends a
       1G burst, its hold is over by the 7th cycle after the first cycle
       past its limit, as for a 10G burst.
     - ``full_1g_gap`` (signal detect high past the limit), ``grant_1g_place``
   * - C5
     - A 10G ONU built to the release-1.0 frame format, which does not read
       GATE flag bit 4, answers 1G discovery windows. Its burst reaches the
       1G receiver as code violations and counts a collision in every 1G
       discovery window, and it can hide a 1G ONU's REGISTER_REQ.
     - low
     - ``DISC_RATE`` resets to 10G only, so such a PON works as before
       until the host opens 1G discovery, and the frame format requires an
       ONU to answer only discovery GATEs of its own rate.
     - ``full_1g_disc`` (ONU models of both rates ignore the other rate's
       windows)
   * - C6
     - The 1G path's per-link events were to join the 10G outcome lane
       through a FIFO. The 1G path's output comes up to 1,100 cycles late
       and overlaps later 10G bursts, so that lane could carry more than
       one event in 4 cycles, the rate on which the statistics queue bound
       rests, and a 10G and a 1G coding drop can come in one cycle.
     - medium
     - The 1G events have a lane of their own, spaced at least 8 cycles
       apart, and ``US_CODE_DROP`` gets a third part in the slow RAM for
       them.
     - ``stats_rate_1g``
   * - M9
     - Payload taken for an FEC start on an error-free line. The bytes 0x5C
       0x55 0xD5 0x55 0x55 at an even position are within 3 bit errors of
       the FEC start pattern (D28.2 is 1 bit from K28.2 in the negative
       column, and the four D21.x match), so the frame ended early and was
       dropped, and the false FEC frame then counted parity code-groups
       over the next plain frame's /S/, which was lost with no count.
       Random payloads match at 9.0 x 10^-10 per even position, one loss
       about every 18 s at full load.
     - high
     - Starts are looked for only outside frames, so payload never opens or
       ends a frame. Inside a plain frame only a K28.5 at an even position
       ends it early, and nothing but the burst end and the length limit
       ends an FEC frame. The suggested exact K28.2 or K28.5 inside a frame
       was not taken, because both are 1 bit from data (D28.2, D28.5 and
       others), so one bit error would end an FEC frame that the code
       corrects, about 2.4 x 10^-3 of 2,000-byte frames at a bit error
       ratio of 10^-4, the loss that M7 removed. A frame whose start is
       then lost is counted by row M13.
     - ``us1g_pcs_payload``
   * - M10
     - The halves routed 1G statistics differently. ``bat_us_mac`` sent 1G
       outcomes on the 10G outcome lane and coding drops through a 16-entry
       FIFO, while ``bat_stats`` gave the 1G path lane 3 with a third part
       of ``US_CODE_DROP``, and rows M8 and C6 disagreed. The interface
       counted 1G coding drops in the cycle of their port event, while
       ``bat_us_mac`` held that event for up to 80 cycles.
     - medium
     - One design, lane 3 of row C6. ``bat_us_mac`` pulses every 1G port
       event at once on a second event vector, which the eight upstream
       frame counters add, and sends the link event on lane 3 at most once
       in 8 cycles, an outcome within 8 cycles and a coding drop within 16,
       joined with the drops of its link. The interface states that a 1G
       LLID's frame events are counted 0 to 16 cycles after their port
       event.
     - ``stats_rate_1g``, ``top_1g_switch_errors``
   * - M11
     - One bit error still ended an FEC frame's data. The data ended at any
       code-group that was a /T/ in either column, and six data
       code-groups are 1 bit from K29.7 (0x3D, 0xBD and 0xF2 at negative
       running disparity, 0x5D, 0xDD and 0xED at positive). At a bit error
       ratio of 10^-4 a 2,000-byte FEC frame was lost in 2.3 x 10^-3 of
       cases.
     - medium
     - The data end where the 20 UI of a code-group and the next are within
       1 bit error of /T/ /R/ in either column. Two data code-groups are at
       least 2 bit errors from that pattern, so a false end needs one error
       on one of few byte pairs and a missed end needs two. The loss is
       about 1.4 x 10^-5 of 2,000-byte frames at 10^-4. The suggested rule
       (a /T/ followed by a non-data code-group, or a non-data code-group
       followed by /R/) was not taken: one bit error that turns the /T/ or
       the /R/ into data hides the end, and a bit error that throws the
       running disparity off makes the next byte non-data, so it loses
       about 1 x 10^-3 of those frames.
     - ``us1g_pcs_delimiters``
   * - M12
     - One discovery length served both rates. A 1G REGISTER_REQ needs
       ``LASER_ON_1G + SYNC_TIME_1G + 42`` TQ (51 with FEC), so
       ``DISC_LEN`` 200 fits only while ``SYNC_TIME_1G`` is at most 126 (117
       with FEC) at ``LASER_ON_1G`` 32, and at the largest 1G overheads no
       1G ONU registers. The 10G grant had the same fault once
       ``LASER_ON + SYNC_TIME`` passed 193 TQ.
     - medium
     - The discovery grant is ``max(DISC_LEN, LASER_ON + SYNC_TIME + 7)``
       at 10G, held at 65,535, and ``max(DISC_LEN, LASER_ON_1G +
       SYNC_TIME_1G + 51)`` at 1G, as for the REGISTER_ACK grant. With the
       reset values both are 200 TQ, and a 10G discovery GATE changes only
       at settings where release 1.0 registered no ONU.
     - ``full_1g_disc``, ``disc_rate``
   * - M13
     - A plain frame was lost with no count. A plain start needed a valid
       /I/ in the two code-groups before it, so one bit error there or in
       the /S/ lost the frame. When it was a burst's first frame, the second
       frame's /S/ became the first start, at least 42 TQ late, and the
       whole burst was discarded as unexpected and its window missed.
     - medium
     - A plain start is found like an FEC start, from its 50 UI (/S/ and
       preamble bytes 1 to 4) within 3 bit errors, with no /I/ needed, so a
       start is lost only with 4 bit errors, about 2 x 10^-11 of frames at
       10^-4. A frame whose start is lost shows as 16 data code-groups in a
       row outside a frame, an orphan run, and counts one ``US_CODE_DROP``,
       on the link too in an accepted unicast burst. A burst is still
       decided by its first start only, and the specification states the
       consequence of a lost first start. The lock time was not used,
       because lock comes anywhere in the sync time.
     - ``us1g_pcs_start``, ``us1g_pcs_delimiters``
   * - M14
     - The ``accept`` came later than the stated 9 cycles. For a start whose
       first UI is at bit 13 to 15 of its word, preamble byte 1 ends two
       cycles later and leaves 8 cycles after that, and a start at bit 15
       needs its 50th UI four cycles later and 6 cycles of decoding and
       delineation, both 10 cycles. The hold from the 10th cycle and the
       leave-out rule rested on 9.
     - low
     - The ``accept`` comes at most 10 cycles after the start's first UI,
       the hold starts in the 11th cycle, and a pulse is left out for a
       start 11 or more cycles before it. The gap ``G1`` is unchanged,
       because it bounds the end of the hold, and the next window's pulse
       comes due at least 61 cycles after the first start of a unicast
       burst.
     - ``us1g_pcs_timing``
   * - M15
     - Stale burst-end wording. Grant arithmetic turned the laser off after
       the gap of the last frame and Burst and frames after its /T/ and /R/,
       the ``G1`` bullet still ended a burst at a code violation, and
       ``bat_us1g_pcs`` latched the start time per burst while the frame
       context holds it per frame. Per burst, the REPORT after a 2,000-byte
       FEC frame would get an RTT about 1,083 TQ too high.
     - low
     - The laser goes off after the gap of the last frame, within the
       grant. The ``G1`` bullet names lost lock, signal detect and the
       limit, as Reception does. Each frame carries the time of its own
       start.
     - ``top_1g_context``
   * - M16
     - Names differed. The Counters section used ``US1G_CW_CORR``,
       ``US1G_FEC_SYMBOLS`` and ``US1G_CW_FAIL`` for the registers
       ``FEC1G_CW_CORR``, ``FEC1G_SYMBOLS`` and ``FEC1G_CW_FAIL``,
       ``mpcp_msg_t`` gained ``rate`` while ``bat_disc`` read ``rate_1g``,
       and ``US1G_CODE_VIOL`` counted disparity errors as well as code
       violations.
     - low
     - ``FEC1G_*`` and ``rate_1g`` everywhere. The counter of invalid
       code-groups is ``US1G_CODE_ERR``, so that its name covers both kinds.
     - ``regs_1g``
   * - M17
     - Two 1G discovery bursts that overlap exactly (equal RTT, same answer
       time) never lock, so they counted no collision, while at 10G signal
       detect without a delimiter counts one.
     - low
     - Signal detect that falls before the limit of a 1G discovery window,
       with no start found while it was high, counts one ``COLLISION``, as
       at 10G. The suggested count after a stated time of signal detect
       without lock was not taken, because that time would have to exceed
       the longest sync time, and the 10G rule needs no constant.
     - ``top_1g_discovery``
   * - M18
     - Figures disagreed. Row M2 gave about 1,000 cycles for the 1G delay
       and the specification 1,100. The protocol model note bounded a
       missing REGISTER_ACK at 9,100 TQ after the window end at both rates,
       while the unit notes give 11,100 TQ at 1G.
     - low
     - Row M2 gives 1,100 cycles, and the model note 1,000 to 9,100 TQ at
       10G and 3,000 to 11,100 TQ at 1G.
     - text only
   * - M19
     - The unit notes gathered each block's syndromes over its data as it
       arrived and again over its parity after the frame, but the decoder
       core was built to take each block's bytes in one run. Fed from the
       frame buffer as data then parity, no block after the first could
       start before the frame's parity began, and each then took 127.5
       cycles against 119.5 to read its data. The outcome of a 2,000-byte
       FEC frame came about 1,093 cycles after its last code-group, with no
       stage of pipeline to spare under the 1,100 of the interface, and the
       buffer needed a second read port.
     - medium
     - ``bat_us1g_fec`` re-encodes each block's data as it arrives and
       XORs the remainder into the received parity. The 16 check bytes
       carry the block's syndromes, and the core takes them as one run with
       ``k`` on a new input as the parity arrives. Only the core's syndrome
       stage changes, a block enters the queue at most 3 cycles after its
       parity, and the outcome comes at most 1,052 cycles after the last
       code-group.
     - ``us1g_fec_budget``,
       ``us1g_fec_mixed`` and the core's own test on check bytes
   * - M20
     - A lock whose third K28.5 ends at bit 0 to 5 of its word skips the
       idle code-group after it, so that no cycle yields three
       code-groups, and kept the running disparity that the K28.5 leaves.
       The sync time carries only K28.5 D16.2 with the K28.5 in the
       negative column, so the next K28.5 was read in the wrong column,
       one strike at 6 of every 16 bit offsets of lock.
     - low
     - The skipped code-group is neither decoded nor checked for strikes,
       but it updates the running disparity as every received code-group
       does.
     - ``us1g_pcs_lock`` (lock at every bit
       of the word, no strike in the sync time)
   * - M21
     - A 1G start is decided 7 to 10 cycles after it arrives, and a
       discovery slot leaves ``i_arm1g`` from the 5th cycle after the first
       cycle past its limit. A burst whose first start arrived just inside
       the limit was checked against no slot and counted unexpected.
     - low
     - Each start is checked against ``i_arm1g`` as it was in the cycle
       before the word that held the last UI of its start code-group.
       Replaced by row M25, which keeps the closed slot instead.
     - ``us1g_pcs_timing`` (first starts at
       the limit of discovery and unicast windows)
   * - M22
     - The unit notes gave ``unexpected`` for a discovery slot that had
       accepted a burst, against the interface rule that a discovery window
       accepts any number of bursts.
     - low
     - Only a unicast slot that has accepted a burst gives ``unexpected``.
     - text only
   * - M23
     - The interface counted an orphan run only in a burst that is not
       discarded. An orphan run that ends at the burst's first start would
       then wait for that start's decision, and its byte could share a
       cycle with the next frame's preamble byte 1, two frames in one cycle
       at the input of ``bat_us1g_fec``.
     - low
     - An orphan run's byte leaves with the run's last code-group, and a
       run before the first start counts on the port whatever that start
       decides. A cycle never holds bytes of two frames, and the limit does
       not apply to orphan runs.
     - ``us1g_pcs_start``
   * - M24
     - An FEC frame that ends bad after some of its blocks are complete was
       dropped before it was stored in the PCS note and rolled back in the
       FEC note, and neither said whether those blocks were counted. With
       one run per block in the core (row M19), a frame cut inside a
       block's parity would also leave a run open there.
     - low
     - Every frame is written as it arrives and rolled back at its last
       byte. Every block whose 16 parity bytes arrived is decoded and
       counted, whatever its frame then does, provided the frame is 64
       bytes or more (row M27). An incomplete block's run is aborted, and
       nothing is decoded or counted for it (row M28, which replaces the
       zero bytes first given here).
     - ``us1g_fec_mixed`` (frames cut in
       their data, in each block's parity and at its 16th parity byte)
   * - M25
     - A unicast 1G window at ``WIN_TOL`` 2 with its burst on time, and
       ``X`` its expected start. The window is popped 16 to 28 UI of
       ``localTime`` after ``X - WIN_TOL`` and its slot shows on
       ``i_arm1g`` from the next cycle,
       but row M21 checked each start against ``i_arm1g`` as it was 7 to
       22 UI before the start's first UI. Every first start up to 39 to 51
       UI after ``X - WIN_TOL`` saw no slot, was counted unexpected and
       its window missed. At ``WIN_TOL`` 2 that reaches 0.55 TQ after the
       expected start, so on-time bursts, REGISTER_ACK bursts included,
       were lost. The same early check read the LLID state before the
       cycle that the interface named (an LLID deregistered 3 cycles after
       the start gave an accept in the notes and ``BURST_DEREG`` in the
       interface). With ``WIN_TOL`` 3 or more, a second first start 120 UI
       after the first, behind a signal detect dip and three K28.5, was
       checked before the first one's accept and accepted too.
     - high
     - Replaces the rule of row M21. A first start is decided in the cycle
       in which its report leaves with preamble byte 1, from ``i_arm1g``
       of that cycle, and the interface gives that cycle once, as the
       cycle whose LLID state counts. ``bat_us_sync`` keeps a closed 1G
       slot on ``o_arm1g``, marked closed, up to the 9th cycle after the
       first cycle past its limit, and counts a missed window when the
       slot leaves. A start past a slot's limit never matches it.
       ``bat_us1g_pcs`` keeps its own accepted flag per slot id. The
       suggested stay of 11 cycles after the close was cut to the 5 that
       the latest decision of a start within the limit needs, so the
       missed count comes sooner and two slots still suffice with a wide
       margin.
     - ``us1g_pcs_timing`` (on-time first
       starts at ``WIN_TOL`` 0 to 3 at every bit of the word, first starts
       at both edges of each span and at the limit of unicast and
       discovery windows, a deregistration in each cycle around the
       decision, the second start after a signal detect dip) and 1G
       windows missed at the limit in ``us_sync_smoke``
   * - M26
     - A single bit error at bit 8 or 9 of /S/, or at bit 3, 4, 5, 7 or 9
       of /SF/, leaves the receiver's running disparity opposite to the
       ONU's. Preamble bytes 1 to 4 read the same in both columns, so the
       first code-group that depends on the column became a disparity
       error and a plain frame was dropped, about 2 x 10^-4 of plain
       frames at a bit error ratio of 10^-4.
     - medium
     - After a start the running disparity is set to the value that the
       error-free start code-group leaves, negative after /S/ and positive
       after /SF/, which the code-group table confirms for both sent in
       the negative column after an /I/. ``bat_us1g_pcs`` keeps the
       running disparity and the classing of code-groups at the
       delineation stage, where the start is known before preamble byte 1
       is classed, and the decoder passes both columns on. Widened by row
       M31 to all 50 UI of the start.
     - ``us1g_pcs_delimiters`` (every single
       bit error in each start code-group, with no frame dropped and
       nothing counted)
   * - M27
     - Back-to-back FEC frames of one byte (``m = 8``) take 40
       code-groups, 25 cycles, and bring one codeword each. At 48 cycles
       a stage the codeword queue grew by about 0.48 a frame, passed 7
       after about 16 frames, and its blocks came back on ``o_lost``,
       neither decoded nor counted, against the counter rule of the
       interface. Every FEC frame of 38 bytes or fewer outruns the solver.
       A lost last block also showed up to 3 cycles after the frame's last
       byte, while ``EV_US1G_BUF_DROP`` comes exactly one cycle after it.
     - medium
     - No valid frame is shorter than 64 bytes with its FCS, and a shorter
       one was already bad. The blocks of an FEC frame under 64 bytes
       (``m`` under 71) are no longer handed to the core, and neither
       decoded nor counted, which the interface states under Counters. A
       codeword then takes at least 90 code-groups, more than a solver
       stage, even on a line that breaks the gap, so the codeword queue
       cannot overflow. ``o_lost`` is removed and the bound is an
       assertion. Stage 1 starts at most one codeword in 48 cycles, which
       keeps the correction store at 14 of its 16 entries on any line, so
       stage 2 never waits. The rule of row M24 on counted blocks is
       narrowed to frames of 64 bytes or more. The store figure is
       replaced by row M33.
     - ``us1g_fec_budget`` (back-to-back FEC
       frames of 1 to 63 bytes, and frames of ``m = 71`` without gap
       behind a 2,000-byte frame, with the queue and store assertions)
   * - M28
     - Row M24 closed the run of an incomplete block with zero bytes, but
       a run is exactly 16 bytes and ``i_last`` marks the last byte of a
       cycle, so a short run had no defined end.
     - low
     - Replaces the zero bytes of row M24. The core takes ``i_abort``,
       which clears the open run so that nothing enters the queue and no
       record leaves. Padding to 16 bytes was not taken, because the
       padded block would hold a queue entry and a solver stage for a
       record that is then dropped, which the budgets do not cover when
       cut bursts follow one another closely.
     - the core's own test (an abort after
       1 to 15 check bytes, then a full run in the next cycle) and
       ``us1g_fec_mixed``
   * - M29
     - An FEC frame with ``n = 1`` whose 16th parity byte starts 1 UI past
       the limit. The notes did not say whether that code-group is a byte
       of the cut frame, so whether its block was decoded and counted was
       open, and the zero byte that carries ``last`` of a cut frame could
       be taken for the missing parity byte.
     - low
     - A cut frame keeps only the bytes whose code-groups are within the
       limit, as the 10G path passes on no block past it. In the example
       the block has 15 parity bytes and is aborted, neither decoded nor
       counted, the frame counts in ``US_CODE_DROP`` and the burst in
       ``BURST_CUT``. The zero byte that carries ``last`` has ``parity``
       and ``data_last`` clear and is not a byte of the frame. Row M34
       moves ``last`` of a frame cut at the limit onto its latest byte
       within the limit, so no zero byte follows in this example.
     - ``us1g_fec_mixed`` and
       ``us1g_pcs_timing`` (the 16th parity byte starting at the limit and
       1 UI past it)
   * - M30
     - The notes gave /S/ followed by /T/ as a frame with no byte, which
       cannot occur, because /T/ and /R/ are 4 bit errors each from D21.2
       and D21.6, beyond the start's tolerance of 3. The case that can
       occur is a start at bit 15 of word ``s`` with signal detect seen
       low in ``s + 2``, so that preamble byte 1 is not part of the burst.
       Its ``burst_end`` was due in ``s + 9`` and its ``accept``, with the
       zero byte, in ``s + 10``, while ``burst_end`` is sent only for an
       accepted burst, and the hold from ``s + 11`` to ``s + 9`` was empty.
       Whether such a start counted for the signal detect collision rule
       was also open.
     - low
     - The example is dropped. A start counts only when its burst is still
       open after the fourth code-group after it, so a start cut short by
       lost lock, signal detect or a pulse is ignored. Every reported
       burst end then comes after the burst's accept, and only the limit
       leaves a frame with no byte. The suggested rule, which decides such
       a start, was not taken: it accepts a burst whose frame has already
       ended and reports the end before the accept. A hold whose first
       cycle comes after its last is empty, which the interface now states
       and which remains possible at the limit and when lock is lost at
       preamble byte 5.
     - ``us1g_pcs_timing`` (signal detect
       seen low in each cycle from the start to preamble byte 5, with the
       start at bits 0, 12, 13 and 15)
   * - M31
     - A single bit error in preamble byte 1 (D21.2) of a plain frame. The
       start tolerates it, but at bits 0, 2, 4, 7, 8 and 9 the byte reads
       as an invalid code-group, which marks a plain frame bad, and at bits
       1, 3, 5 and 6 it reads as D23.2, D29.2, D31.2 or D21.4, valid in
       the negative column but leaving the running disparity positive, so
       that preamble byte 5 (D0.0 for LLID 0) became a disparity error. Byte
       1 is covered by neither the CRC-8 nor the FCS, so about 10^-3 of
       intact plain frames were dropped at a bit error ratio of 10^-4. Row
       M26 protected the start code-group only.
     - medium
     - All 50 UI of a start are taken as the start, for both kinds. Preamble
       bytes 1 to 4 take their known values (0x55, 0xD5, 0x55 and 0x55, as
       in the LLID preamble), are not classed, count as valid for the
       strikes and are not counted in ``US1G_CODE_ERR``. The running
       disparity is set after preamble byte 4 instead of after the start
       code-group, to the same values. In an FEC frame the four bytes enter
       block 0 with their known values, so errors in them are no longer
       symbol errors. Replaces the scope of row M26.
     - ``us1g_pcs_delimiters`` (every single
       bit error in each of the 50 UI of both starts, and random patterns of
       2 and 3 errors in them, with no frame dropped, no strike and nothing
       counted)
   * - M32
     - A 1G discovery window A at ``WIN_TOL`` 2, followed by a 10G window B
       with ``RX_RESET_LEAD`` 40, so that ``G1`` is 49 TQ and B's pulse is
       due 7 TQ after A's limit. With ``localTime`` of cycle ``F - 1``
       exactly at the limit, B's pulse rises in ``F + 8``. A 1G start at
       bit 13 of ``F - 1``, past the limit, reports ``unexpected`` in
       ``F + 9``, while the delimiter search, running again from ``F + 8``,
       could report an unexpected 10G burst in the same cycle. The notes
       claimed the two receivers never report in one cycle, and the outcome
       of two ``EV_BURST_UNEXPECTED`` in one cycle was not stated.
     - low
     - The delimiter search takes no hit, and the 10G signal detect rule is
       off, also in the 8 cycles of a pulse in which ``o_pma_rx_rate``
       falls from 1 to 0, which the interface states. The 1G receiver
       reports on words before the pulse by its 7th cycle, so the claim now
       holds. Counting both reports with a 2-bit increment was not taken,
       because it widens the port event vector for one counter, while
       keeping the receivers apart covers every event and link lane at
       once. The receiver is in reset
       during the pulse, so only a burst sent outside every grant can go
       uncounted.
     - ``us_sync_smoke`` (a 10G delimiter in
       each cycle of a pulse after a 1G window, with 1G starts decided in
       the same cycles)
   * - M33
     - Stage 1 at 8 cycles and stage 2 at 32 (``k = 239``) or 11
       (``k = 71``), both within the 48 allowed. A 2,000-byte FEC frame
       followed by 64-byte FEC frames at the shortest gap reaches 15
       records in the correction store at about cycle 1,030, against the
       bound of 14. Working the case through further, a plain 2,000-byte
       frame followed by the same FEC frames reaches 16, and a line that
       breaks the gap would bring 18, against the claim that the bound held
       on any line.
     - low
     - The store bound is 16 for any stage times up to 48 cycles on a line
       that keeps the gap, reached behind a plain 2,000-byte frame, so the
       16 entries suffice with none spare. On a line that breaks the gap
       stage 2 waits for a free entry. The wait always ends, because
       records are written and freed in block order. The assertion checks
       that no record is written to a full store, and the budget test
       checks that stage 2 never waits on a line that keeps the gap.
       Bounding the record latency was not taken, because it would add a
       delay line for a bound that the 16 entries already meet. Replaces
       the store figure of row M27.
     - ``us1g_fec_budget`` (both cases, and lines that break the gap
       behind plain and FEC 2,000-byte frames, against the queue and store
       assertions). The stage times are those of the design and the bench
       cannot vary them, so the fastest and slowest stage times are covered
       by the arithmetic of the unit notes only.
   * - M34
     - The FEC frame of row M29 (``n = 1``, the 16th parity byte starting 1
       UI past the limit, the 15th leaving in ``F + 7``). The notes put
       ``last`` on a zero byte in the cycle of the cut, which was defined
       nowhere for the limit, so whether ``last`` rode on the 15th parity
       byte or a zero byte, and in which cycle, was open, and with it the
       cycles of ``o_code_drop``, the abort and the ``US_CODE_DROP`` port
       event. The abort rule also did not exempt FEC frames with ``m``
       under 71, which have no open run.
     - low
     - A frame cut at the limit gets ``last`` with ``bad`` on its latest
       byte within the limit, which is known from arrival times alone. In
       the example the 15th parity byte carries ``last`` in ``F + 7``,
       ``o_code_drop`` follows in ``F + 8`` and the abort at most 3 cycles
       after ``F + 7``. The zero byte is kept for a frame with no byte of its
       own and for frames ended early or with their burst, in the 8th cycle
       after the end cycle, and the latest byte carries ``last`` when it
       leaves in that cycle. A frame with ``m`` under 71 needs no abort.
       Replaces the zero byte of row M29 at the limit.
     - ``us1g_pcs_timing`` (frames of both
       kinds cut with their latest byte within the limit at each UI of the
       limit) and ``us1g_fec_mixed`` (the example, and frames with ``m``
       under 71 cut in their parity)
   * - M35
     - A 1G client stalled with the MAC's output FIFO full, then a good
       REGISTER_ACK. The packing rule wrote every frame from DA on into the
       FIFO, so the REGISTER_ACK was marked and dropped as
       ``OUT1G_OVERFLOW`` and never left on ``o_msg1g``, and its LLID was
       deregistered. This went against the reason table, where
       ``OUT1G_OVERFLOW`` is for client frames only, against the
       interface's rule that MPCP frames never reach the client, and
       against the 10G unit, whose output FIFO takes only client frames.
     - medium
     - A frame with EtherType 0x8808 is never written to the FIFO and never
       marked. The EtherType is complete with the 21st byte from preamble
       byte 1, before a first full beat can be written, so nothing has to be
       rolled back. The outcome of an MPCP frame is ``OUT1G_MPCP`` or
       ``OUT1G_MPCP_DROP`` whatever the FIFO level.
     - ``us1g_mac_overflow`` (with the client stalled and exactly 256 beats
       held, a good REPORT, REGISTER_ACK and REGISTER_REQ each leave as a
       message with ``OUT1G_MPCP``, and an MPCP frame with another opcode
       gives ``OUT1G_MPCP_DROP``)
   * - M36
     - An MPCP frame whose start is 10 UI past a TQ (``fifth`` 2, ``ui``
       2). The unit notes said only "the rounded arrival of start", while
       the interface rounds 10 UI and more up, and ``time_round`` or
       ``ltime_round`` of the package would round this start down, giving
       an RTT 1 TQ short.
     - low
     - The notes state the rule: the arrival is ``start.tq``, plus one when
       4 ``fifth`` + ``ui`` is 10 or more. The RTL was checked to do exactly
       this, and the package functions are named as not to be used.
     - ``us1g_mac_mpcp`` (messages with the start 9, 10 and 11 UI past a
       TQ, each required at least once, RTT from the generator)
   * - M37
     - A client stalled with 4 beats in the read stage. The notes said a
       stalled client could leave up to 260 beats in the unit, while the
       interface's Numbers table gives 256 beats for the 1G output buffer,
       and the overflow test accepted either outcome for frames between the
       two.
     - low
     - The room check counts the beats in the read stage, so the unit holds
       exactly 256 beats of committed and open frames that the client has
       not taken, as the interface says. With the client stalled the 257th
       beat overflows.
     - ``us1g_mac_overflow`` (with the client stalled, a frame that brings
       the held beats to 257 is dropped and one that brings them to exactly
       256 is committed, every outcome exact)
   * - M38
     - A client stalled on the last beat of one frame while the next frame
       is committed. The notes said a frame's first beat is offered at most
       2 cycles after its commit, which cannot hold while the frame before
       it is still being taken.
     - low
     - A frame's first beat is offered at most 2 cycles after its commit,
       or after the cycle in which the last beat of the frame before it is
       taken, whichever is later. The testbench's relation checker already
       used this bound.
     - every ``us1g_mac_*`` test, whose checker requires each beat by the
       later of the two cycles
   * - M39
     - A 1G discovery window at the least ``SYNC_TIME_1G`` of 4 TQ. Noise
       after one ONU's burst loses lock in word ``w``, and a second ONU's
       burst locks at once and sends its /S/ after four /I/ in word
       ``w + 6``. The comma search resumes only with word ``w + 7``, so the
       start is never seen and nothing is counted for the burst.
     - medium
     - Fixed in the gearbox. Lost lock now comes back from the delineation
       without a register, in word ``w + 5``. A shadow state follows the
       newest lock found in the four words before, and in word ``w + 5`` it
       takes over and opens the new burst, so that every code-group from
       there on leaves at the new alignment. Any burst whose /I/ begin after
       the code-group that lost lock, with ``i_sd`` high from its /I/ to its
       start, is thus seen at 4 TQ (bat_us1g_pcs, unit notes). Rows M45 and
       M46 made the rules of the shadow exact.
     - ``us1g_pcs_relock`` (a second burst of a discovery window at 4 TQ
       whose /I/ begin right after the fourth strike or up to bit 31 from
       word ``w``, plain and FEC, each accepted with its arrival time and
       its frame delivered)
   * - M40
     - A frame cut at the limit, followed past the limit by the data of a
       frame whose start has 4 bit errors. The interface counted the orphan
       run, because the limit does not apply to orphan runs, while the PCS
       notes report nothing of a burst after its cut.
     - medium
     - The interface states that after a cut nothing more of the burst is
       counted, orphan runs included, as the PCS does.
     - ``us1g_pcs_timing`` (frames cut at each UI of the limit with code
       after them)
   * - M41
     - A plain frame in a discovery window open at the limit, with a K28.5
       at an even position just past it, or a code violation past the limit
       before the /T/. The interface ended the frame early and counted a
       collision or ``US1G_CODE_ERR``, while the PCS cuts it and counts
       neither.
     - medium
     - The interface states that a frame still open at the limit is cut,
       and that code-groups past the limit end no frame early and count no
       collision and nothing in ``US1G_CODE_ERR``, as the PCS does.
     - ``us1g_pcs_timing`` (K28.5 at and past the limit)
   * - M42
     - A first start of an inactive LLID or an unexpected one, decided in
       the 9th or 10th cycle after its first UI. The interface left the
       window's pulse out only 11 cycles after the first UI, while the burst
       receiver leaves it out from the report for a deregistered start and
       not at all for an unexpected one, which carries no slot id.
     - low
     - The interface states the rule of the receiver. Placement never puts a
       pulse that soon after a start within tolerance, so it does not show
       at the ports.
     - none needed at the ports, ``us_sync_smoke`` covers the report cycles
   * - M43
     - ``CNT_CLEAR`` in the cycle of a corrected 1G codeword of 5 symbols.
       The notes of ``bat_stats_port`` said the counter then reads one or
       two, while it reads 5.
     - low
     - The notes say that the counter reads that cycle's amount, as the
       interface does.
     - ``stats_port_1g``
   * - M44
     - A plain 2,000-byte frame followed by 64-byte FEC frames on a line
       that breaks the gap. Stage 2 holds its 17th record for about 100
       cycles while the store is full, against the rule that no stage takes
       more than 48 cycles.
     - low
     - The stage time does not count the cycles in which stage 2 holds a
       finished record for the store, which is what the assertion measures.
     - ``us1g_fec_budget`` (lines that break the gap, under the stage
       assertion)
   * - M45
     - A 1G discovery window at ``SYNC_TIME_1G`` 4 TQ. Lock is lost on a
       code-group that ends at bit 3 of word ``w`` and the next burst's /I/
       begin at bit 4. Its third K28.5 ends at bit 5 of ``w + 3``, so the
       shadow holds that lock, and its /S/ starts at bit 4 of ``w + 5``.
       ``i_sd`` is low for word ``w + 4`` only. The notes drop the shadow
       only in a word that is not examined, and a word with ``i_sd`` low is
       examined (interface, Receiver, and the notes' own example of a pulse
       or a fall of ``i_rate1g``), so the shadow takes over in ``w + 5`` and
       the burst is accepted with its frame. The same lock found by the
       ordinary search ends with its burst at the low signal detect
       (interface, Reception), the /S/ then opens nothing, and the fall of
       signal detect after the burst counts a ``COLLISION``. A test cannot
       tell which outcome is required.
     - medium
     - As proposed. The RTL and the test's receiver model already dropped
       the shadow in every word in which the comma search does not run,
       ``i_sd`` low included, and never took it over in such a word, so only
       the notes change. They name those words (``i_sd`` low, a pulse,
       ``i_rate1g`` low), and they and row M39 claim the relock for a burst
       with signal detect high from its /I/ to its start. Such a burst with
       ``i_sd`` low for a word in between can only be locked on three /I/
       after that word, as one that begins there.
     - ``us1g_pcs_relock`` (``i_sd`` low for one word at each of ``w + 1``
       to ``w + 5``, with the second burst's /I/ from bit 4, 20 and 28 of
       ``w``, plain and FEC: the burst is accepted with its frame exactly
       when its second /I/ begins after the low word, and otherwise it is
       neither accepted nor unexpected, its frame is not delivered and the
       fall of signal detect at its end counts a collision, while the short
       fall counts none)
   * - M46
     - Lock lost on a code-group that ends at bit 0 to 5 of word ``w``, and
       a burst whose /I/ begin right after it. Its first K28.5 ends in
       ``w`` itself, while the notes say the search runs in the four words
       after ``w``. When the shadow holds a lock and a lock at another
       alignment is found in the word in which the loss arrives (two
       overlapping discovery bursts), the notes give both the takeover and
       the new lock, with no order. The README still lists the blind time
       of row M39 as a known issue, and the test plan has no row for
       ``us1g_pcs_relock``.
     - low
     - As proposed, and the RTL already did so. The notes say that the
       search runs in every word in which it may run, locked or not, that
       the shadow follows each lock it finds for four words, and that a
       lock found in the word of the loss wins over the shadow as the newer.
       They also say that the code-groups of ``w`` after the lost one and
       those of the four words after it, still at the old alignment, are not
       delineated and count no strike, because the burst ended with its
       loss. The new burst starts with no strike. The README item is gone,
       and the test plan still has no row for ``us1g_pcs_relock``.
     - ``us1g_pcs_relock`` (/I/ from right after the fourth strike, and
       three overlapping discovery bursts: the second burst's /I/ at
       another alignment cause the strikes and leave the shadow a lock
       found in ``w + 1`` or ``w + 2``, and the third, at an alignment other
       than the second's, locks in ``w + 5`` and is accepted with its frame)
   * - M47
     - A REGISTER with ``rate_1g`` is presented in cycle ``p`` while a
       2,000-byte client frame leaves, so it is loaded as the candidate in
       ``p`` and taken about 120 cycles later. A write of ``SYNC_TIME_1G``
       from 54 to 60 completes in ``p + 10``. The unit notes now put 54 in
       the REGISTER, while the interface (MPCP frames) gives the register
       values of the cycle in which the MAC takes the frame, 60, and a test
       or ONU model written from it expects 60. The REGISTER_ACK window is
       formed from the registers after the REGISTER left, so with 54 the
       ONU's /S/ arrives 6 TQ before the expected start, outside
       ``WIN_TOL``, and the burst counts unexpected and the window missed.
       Under the interface rule only a write between the take and the grant
       request has that effect. The new rule also rests on cycles that no
       port shows: the cycle in which a REGISTER displaces a waiting GATE is
       not given relative to its presentation, and the reload of the
       displaced GATE falls under neither clause. Even with no client frame,
       a write completing in ``p`` or ``p + 1`` before the take in ``p + 2``
       differs.
     - medium
     - The builder is kept and the interface changes with it (MPCP
       frames): the values are those of the cycle in which the descriptor is
       loaded, the first cycle it is presented with no other MPCP frame
       waiting, and a GATE displaced by a REGISTER is loaded again with the
       values of its new load cycle. Because the overheads reach an ONU only
       in its REGISTER and placement reads them per request, no sampling
       cycle keeps a write in service safe (the case above fails under the
       take rule too when the write falls between the take and the grant
       request), so the interface now says that the host changes a rate's
       overheads only while no ONU of that rate is registered or
       registering. The test of the row then found that no descriptor
       loads in the two cycles after a frame is sent, while the frame's
       first bytes are read, so a displaced GATE loads in the third cycle
       after the REGISTER's take. The interface states that rule too.
     - ``ds_mac_mpcp_sample`` (writes of the overheads, sync times and
       ``OLT_MAC_LO`` in each cycle from ``p - 3`` to the /S/, with and
       without a client frame, and with a REGISTER displacing a 1G
       discovery GATE)
   * - M48
     - A unicast GATE waits behind a client frame and is taken in ``t``.
       Its timestamp ``T`` is written 4 cycles later and its first grant
       starts at ``T + 650``. ``GATE_LEAD`` is written from 625 to 700,
       completing in ``t - 1``. The multiplexer paragraph checks the GATE
       when it is taken, which cancels it. The new sentence, that the late
       check reads ``GATE_LEAD`` in every cycle up to the take, fits a
       check registered a cycle ahead, which still sees 625 and sends it,
       and also a sticky late flag: with writes from 625 to 2,000 in
       ``t - 50`` and back to 625 in ``t - 20`` the GATE is cancelled under
       that reading and sent under the other. ``EV_DS_GATE_CANCEL`` and the
       ONU's grant are thus open.
     - medium
     - The interface (MPCP frames) and the notes name the cycle: the check
       at the take uses ``GATE_LEAD`` as it stood three cycles before, so a
       write that completes in ``w`` applies to GATEs taken from ``w + 3``.
       With that rule no sticky reading remains.
     - ``ds_mac_mpcp_sample`` (a GATE at the lateness edge with
       ``GATE_LEAD`` writes completing in each cycle from ``t - 4`` to
       ``t``, and a raise and lowering while it waits)
   * - M49
     - ``OLT_MAC_LO`` and ``OLT_MAC_HI`` are written in two accesses that
       complete in ``c`` and ``c + 2``. A GATE or REGISTER that samples in
       ``c + 1`` or ``c + 2`` carries a source address that is neither the
       old nor the new one, under either sampling rule, and no document
       says so. The README's known issue on MPCP frame fields now says the
       notes use the take cycle, the opposite of the changed notes.
     - low
     - The interface (MPCP frames) says that a frame loaded between the
       two writes carries one half of each, so the host changes
       ``OLT_MAC`` with MPCP frames stopped. The README item is gone.
     - none needed at the ports beyond row M47
   * - M50
     - A routed unit whose final constraints carry another minimum port
       delay than ``syn/bat_olt.sdc`` sets, for example 0.64 ns on every
       input (the budget that the shared hold budget replaced) and 5 ns on
       every output, which leaves the outputs with no hold check. The layout
       check asks only that every port bit have a minimum and a maximum
       delay and reads no value, and the sign-off figures are the worst
       slacks under whatever constraints the flow holds. A copy of the
       routed ``bat_time`` with its final constraints changed this way
       passed the check, while the same copy with one output's minimum
       delay removed failed it. The flow carries the values through
       unchanged today (each step reads the constraints that the step before
       wrote, and the final constraints of all fourteen units hold 0 ns and
       -0.1 ns), so no layout is affected yet. A change in the flow would
       take the hold budget of every path between units away unseen.
     - low
     - fixed: ``syn/check_layout.py`` fails a unit whose final constraints
       carry a minimum port delay other than the ``in_min`` or ``out_min``
       of ``syn/bat_olt.sdc``
     - ``make pnr`` (the check passed on all fourteen routed units, and
       failed the routed ``bat_time`` with one input's minimum changed to
       0.64 ns)
   * - M51
     - An FEC frame in which the ONU sends /V/ in place of a parity byte,
       in its column, and one line bit error in the code-group just before
       it leaves another data code-group of the other disparity. D0.0 in
       the negative column (``1001110100``) received as ``1001110110`` is
       D0.6, valid in that column, and leaves the disparity positive, so
       the /V/ (``0111101000``) arrives as a disparity error. The interface
       does not say whether a K30.7 in the other column is a /V/. Its
       classing rule makes it an invalid code-group, which an FEC frame
       leaves to the decoder, so the frame is not marked bad and counts once
       in ``US1G_CODE_ERR``. The decoder corrects both symbols, the FCS
       passes and the frame that the ONU flagged is delivered, as for any
       parity /V/ before the fix. A /V/ in the data behaves the same, and a
       plain frame is marked bad either way. The byte that such a code-group
       stands for is also given twice, as a disparity error (its table
       entry) and as a special code-group (0x00), and the RTL and the
       testbench's receiver model both take 0x00.
     - low
     - none in the design: a K30.7 in the other column is as likely a line
       error in a byte as a /V/, and the decoder must correct the former.
       The interface now states that it is a disparity error, left to the
       decoder, and that it stands for 0x00, and the README lists the case
       among the known issues
     - none yet. A single run of the 1G PCS unit testbench on the fixed RTL,
       with this case at parity bytes 1, 7 and 16 of 64-byte frames, left
       the three frames without bad in the RTL and the receiver model
       alike, and dropped the same frames sent without the bit error.
   * - M52
     - The resets keep the block's budget of 0.64 ns inside each unit, but
       the block counts it from the edge at its own ``i_clk`` and a unit
       times it from the edge at the unit's ``i_clk``, which the top's
       clock reaches later. A data input keeps the whole 0.64 ns for that
       delay, a reset only the hold slack left after the unit's repair. At
       the fast corner that slack is +0.496 ns from ``i_presetn`` into
       ``u_win.stats_orphan_r`` of ``bat_regs``, +0.547 ns from
       ``i_rst_n`` in the same unit, +0.574 ns in ``bat_stats`` and
       +0.609 ns in ``bat_us1g_mac``. A top clock that reaches
       ``bat_regs`` 0.5 ns after the block's ``i_clk`` thus misses hold on
       that register, which can leave reset a cycle before the rest of the
       unit. The block timing takes the top's clock as ideal and gives
       paths from the block's ports no allowance, and no document bounds
       the insertion delay of the top's clock, so no run can show it.
     - medium
     - not fixed in the layout. The top's clock is not built, and the
       README states the bound that it must meet: every unit's clock pin
       within 0.1 ns of the others, and no later than 0.45 ns after the
       block's ``i_clk`` at the fast corner, which the reset slacks above
       allow with 0.05 ns to spare. A layout with ``reset_min`` lowered
       by that allowance was not tried.
     - none yet. Timing of the routed ``bat_regs``, ``bat_stats``,
       ``bat_us1g_mac`` and ``bat_time`` alone at the fast corner gave
       the slacks above (+0.682 ns in ``bat_time``).
   * - M53
     - The hold budget between units now rests on the hold check of every
       unit's outputs from its registers, but the layout check reads the
       exceptions of the final constraints only for the names of the reset
       ports. In a copy of the routed ``bat_us1g_pcs``, the hold exception
       of its final constraints was written without its ``-from`` list,
       which removes every hold check at the outputs (165 endpoints at the
       fast corner before, none after), and a case analysis holding
       ``i_rst_n`` at 1 was added, which removes every hold check from the
       reset (1,263 endpoints before, none after). The check passed the
       copy. No flow step changes the exceptions today, so no layout is
       affected yet.
     - low
     - fixed: ``syn/check_layout.py`` fails a unit whose final constraints
       hold a command other than clocks, port delays, drive, load and false
       paths, or a false path other than the cut on signal detect and the
       hold cut from exactly the data inputs to exactly the outputs
     - ``make pnr`` (the check passed on all fourteen routed units, and
       failed copies of ``bat_us1g_pcs`` with a case analysis added or one
       port left out of the hold cut)
   * - M54
     - The period restarted whenever ``DISC_EN`` was clear, and the change
       as proposed kept that. A discovery request is loaded at ``T``, the
       host clears ``DISC_EN`` at ``T + 1`` and sets it at ``T + 3``: the
       next request is loaded at once, so at ``DISC_PERIOD`` 15,625 and
       ``DBA_CYCLE`` 15,625 two discovery windows fall in one allocation
       cycle, against the bound that assumes one. The interface's own
       procedure for raising ``WIN_TOL`` clears and sets ``DISC_EN`` the
       same way.
     - medium
     - The time since the last request runs on while ``DISC_EN`` is clear,
       and only the reset hold makes a window due at once. The register
       table states when the first window after ``DISC_EN`` is set comes.
     - ``disc_period`` (``DISC_EN`` clear for two cycles, for 3,000,000 TQ
       and for more than 2^32 TQ), ``top_disc_en_toggle``
   * - M55
     - ``ONU_TIMEOUT`` is reset with the configuration, so after a pulse of
       ``i_rst_n`` the hold runs on the reset value of 3,125,000 TQ. ONUs
       with a 1 s timeout and a host that writes ``ONU_TIMEOUT`` 60 ms after
       the sweep get discovery open at 50.1 ms, while ONUs of before the
       reset may still hold their LLIDs.
     - medium
     - Resets states the host's duty: with ONUs that time out later than the
       reset value, ``ONU_TIMEOUT`` is written while ``STATUS.DISC_HOLD``
       reads 1. The hold follows such a write. No RTL change.
     - ``disc_hold_timeout`` (the reset value raised to 0xFFFFFFFF during the
       hold), ``top_rst_datapath`` (writes it during the hold)
   * - M56
     - The proposed change did not say whether the load of a request or the
       set of the due flag wins in the load cycle. With the set winning, a
       request loaded at 1,000,003 after one at 0 with ``DISC_PERIOD``
       1,000,000 leaves the flag set, and requests follow back to back.
     - low
     - The load clears the flag ahead of a set in the same cycle, as the
       unit notes say.
     - ``disc_period`` (requests exactly ``DISC_PERIOD`` or 1 TQ more apart)
   * - M57
     - The interface named ``O = min(ONU_TIMEOUT, 2^27 - 2^14)`` only in the
       allocator's poll rule. The LAST_SEEN row gave the REGISTER_REQ
       deadline as its unit plus ``ONU_TIMEOUT / 4096`` plus 2, which at
       0xFFFFFFFF is the unit plus 1 modulo 2^16, where the unit and model
       notes give the unit plus 32,766.
     - low
     - ``O`` is defined once, in the ``ONU_TIMEOUT`` row, and Resets,
       LAST_SEEN, the poll rule and its bound, and the model notes' reset
       hold case use it.
     - ``disc_largest`` (LAST_SEEN of a REGISTERING LLID at 0xFFFFFFFF),
       ``disc_hold_timeout``
   * - M58
     - The notes on ``bat_time`` said that every comparison of two times is
       a signed 32-bit difference. With ``DISC_PERIOD`` 3,000,000,000 and
       2,999,999,999 TQ since the last request, that rule reads the window
       as overdue, which is the fault being fixed.
     - low
     - The notes state the exception: the discovery unit compares the time
       since the sweep and the time since its last request unsigned.
     - ``disc_period`` (0xC000_0000 and 0xFFFFFFFF)
   * - M59
     - The model notes gave the quarantine release as
       ``((t + max(i_horizon, ONU_TIMEOUT)) >> 12) + 1`` units, without the
       6,400 TQ of the unit notes and the RTL. With ``t`` 0, ``i_horizon``
       200,000 and ``ONU_TIMEOUT`` 3,125,000 the two differ by 6,152 TQ.
     - low
     - The model notes' row now reads
       ``((t + max(min(i_horizon, 2^27 - 2^14), O) + 6400) >> 12) + 1``, as
       the RTL forms it. No RTL change.
     - ``disc_quar_release``, ``disc_largest``
   * - M60
     - The port counter notes said that the eight upstream frame counters
       ``US_CRC8_DROP`` to ``US_MPCP_DROP`` add their event bit and the 1G
       bit, so each can add 2 in a cycle, and the next sentence, added by
       the change, that ``US_CODE_DROP`` (one of the eight) adds up to 4 and
       does not read its event bit. A 10G burst that ends on an /S/ block in
       the second slot after an /S/ in the first, inside a frame, in the
       cycle of a 1G coding drop, adds 4. The Second source notes of
       ``bat_us_mac`` also said that a 10G and a 1G event of one counter
       count two.
     - low
     - The notes say that seven of the eight add their event bit and can add
       2, and that ``US_CODE_DROP`` adds ``i_code_count`` and its 1G bit.
       The Second source notes say only that the 1G bits are added to the
       10G amounts. No RTL change.
     - ``stats_port_1g`` (10G counts of 0 to 3 with the 1G bit in one cycle)
   * - M61
     - The bound of three coding drops a cycle was argued from a start
       inside a frame and an invalid block only. A terminate block that ends
       a frame under 64 bytes is also a coding drop: an /S/ inside a frame
       in the first slot and a /T/ 8 bytes later in the second give two in
       one cycle, by neither listed cause.
     - low
     - The notes list every block that ends a frame on a coding check (a
       start inside a frame, an invalid block, a terminate block of a frame
       under 64 or over 2,000 bytes or without its whole preamble). No block
       both ends and starts a frame other than a start, so the bound of
       three holds. ``a_code_drops_range`` checks it.
     - ``us_mac_code_runs``, ``top_code_drop_burst`` (runs that end at a
       terminate block under 64 bytes)
   * - M62
     - The interface gave the case one cut and one collision. Burst X of a
       discovery window ends on an end delimiter 10 bits past the limit, and
       the delimiter of burst Y starts 10 bits before the limit, inside that
       end delimiter. X "stays open ... until it is cut at the limit ... or
       a new delimiter ends it first", and Y's delimiter is "a delimiter
       inside a burst". The RTL ends X at N, counts no collision, and decides
       two cuts, of which its OR of cut sources counted one.
     - medium
     - The interface states the outcome: in a discovery window a delimiter
       that starts inside the end delimiter that is the N of the burst
       before it begins a new burst, counts no collision and does not end
       that burst first, so X keeps its cut and the limit cuts Y, provided
       the receiver keeps that end delimiter's block pair for X. Otherwise
       the end delimiter is never examined and the delimiter counts a
       collision, as the RTL did before. The aligner counts the second of
       two cuts of one cycle a cycle later.
     - ``us_sync_cut_pair``
   * - M63
     - The units note of the change did not say that no collision is
       counted, that Y is accepted, when the two cuts fall in one cycle, or
       which cut is late, so a test could not derive the expected events.
     - low
     - The note says all four.
     - ``us_sync_cut_pair``
   * - M64
     - The first wording, "A burst ends at N", also covered a unicast burst
       ended by its parity headers, which stays open to its limit, and a
       second delimiter in a unicast window, which is unexpected.
     - low
     - The sentence is confined to a discovery window and to an end
       delimiter that is the burst's N.
     - \-
   * - M65
     - The collision rule of the interface ("a delimiter inside a burst") and
       the first special case of ``bat_us_sync`` (a delimiter accepted while
       an older burst is open counts ``EV_COLLISION``) had no exception for
       the case of row M62, so they still gave a collision.
     - low
     - Both name the exception. The architecture's "two that overlap show
       up as a delimiter inside a burst" is read with the burst ending at
       its end delimiter.
     - \-
   * - M66
     - A delimiter that starts before X's end delimiter, inside its last
       parity blocks, is a delimiter inside a burst and must count a
       collision. The aligner counts none when X's end delimiter lies in a
       block pair that it keeps from before the delimiter, up to 131 bits
       before the end delimiter. Found by reading the aligner.
     - medium
     - Not fixed. It is listed among the known issues of the README. It is
       not a case of two events in one cycle, and its fix changes which
       blocks end a burst.
     - none yet
