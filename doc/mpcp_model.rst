MPCP protocol models
====================

Registration is the part of Batna-OLT where a mistake gives one LLID to two
ONUs, so we checked it in Murphi before bat_disc was written. There are two
models in ``model/``. ``mpcp_reg.m`` holds the messages between the OLT and
two ONUs. ``llid_pipe.m`` holds bat_disc's LLID pipeline cycle by cycle. The
rules below that came out of them are part of the specification, and the
pipeline section is the specification of that pipeline.

``make model`` runs both with rumur and checks every property. It also runs
each variant in the table of findings, which breaks one rule, and requires
that variant to fail. This shows that the properties can fail.

Registration model
------------------

The model has two ONUs with one logical link each and two LLIDs. Time moves in
ticks, and a tick is much longer than any queue or fiber delay, so the
REGISTER queue drains inside a tick. A GATE can wait across one tick boundary
in the GATE queue, but it leaves before its window starts. Timers count ticks.

What it covers:

- The discovery GATE, REGISTER_REQ, REGISTER with register, deny and
  deregister flags, the REGISTER_ACK grant and REGISTER_ACK.
- The REGISTER_ACK grant asked for only after the REGISTER has left, and the
  REGISTER built a few cycles after the request, so that the order matters.
- The multiplexer order REGISTER, then GATE, and the GATE filter that drops a
  queued unicast GATE whose LLID is neither REGISTERING nor REGISTERED.
- Windows placed up to the schedule horizon ahead, at most three at a time,
  that outlive the OLT's reset on the ONUs' side.
- The MPCP timeout on both sides, host deregistration, the ONU's deregister
  request, a missing REGISTER_ACK, the quarantine FIFO released after
  ``max(horizon, ONU timeout)``, and discovery held closed after the OLT's
  datapath reset.
- Loss of any downstream frame to any ONU, and loss of any upstream burst.
  Upstream loss stands for a collision, an uncorrectable codeword and a burst
  outside its window.

The ONU state machine is IDLE, WAIT_REGISTER, WAIT_GATE and REGISTERED. A
frame that a state does not expect fails an assertion, and so does a
REGISTER_ACK or REPORT that reaches an OLT state which cannot take it.

The properties are these:

- An LLID is never held by two ONUs.
- An ONU never holds an LLID that the OLT has given to another ONU.
- A burst that the OLT accepts comes from the ONU that owns the LLID.
- No window placed for an earlier owner is still pending when the LLID has a
  new owner.
- The free list and the quarantine FIFO agree with the LLID states, hold each
  LLID once, and the quarantine FIFO is in release order.
- No LLID is handed out during the reset hold.
- The REGISTER_ACK grant's GATE never leaves before its REGISTER.
- From every state both ONUs can still reach REGISTERED (rumur's liveness
  check). The run without resets and host deregistration checks this without
  their help.

What it leaves out:

- Clock offsets between the OLT and the ONUs and the fiber delay, which are
  shorter than a tick. The timeout and quarantine numbers below carry the
  margin for them.
- More than one logical link per ONU, more than three windows at once, and
  GATEs with several grants.
- The REPORT contents, allocation and ranging. A REPORT is only a refresh.
- The discovery period. A discovery window opens whenever none is open.

Pipeline model
--------------

The model has two LLIDs and two ONU MAC values. It runs the slot rotation
below edge by edge, with both RAMs at one cycle of read latency and their read
data undefined in the cycle after a write, so that a read used after a write
is an error. Time moves in last-seen units at most once per sweeper pass, and
every stored time is kept as its distance from now.

Its properties are these:

- No RAM port is used twice in a cycle.
- The sweeper decides on the last-seen value that the RAM holds at its
  decision.
- Every host read returns what the RAM holds, within the host bound.
- The REGISTER of a deregistration carries the MAC recorded at registration.
- No LLID is released before its deregister REGISTER is queued, is
  deregistered twice, or appears on a list twice, and the REGISTER FIFO and
  quarantine FIFO never overflow.
- A REGISTERED LLID is swept within two units of its timeout.

What it leaves out:

- The wrap of the 16-bit last-seen field. Stored times are ages in the model,
  so the modulo comparisons are not checked here. The unit test
  ``disc_largest`` takes them to the edge of their half range and across the
  wrap of the field.
- Host reads other than in the worst-case arrival slot, and LLID_STATE reads,
  which come from flops.
- The last-seen and MAC words of a FREE or QUARANTINE LLID, which only the
  host reads, and the liveness check, which took too long at this size.

LLID pipeline
-------------

bat_disc keeps the LLID states, the free list and the quarantine FIFO in
flops. The last-seen RAM (256 x 16) and the ONU MAC RAM (256 x 48) are single
port. A four-cycle rotation gives each RAM port one user per cycle. The
rotation starts at slot 0 in the first cycle after the table-clear sweep.

.. list-table::
   :header-rows: 1
   :widths: 8 30 26 36

   * - slot
     - last-seen RAM
     - ONU MAC RAM
     - LLID states and lists
   * - 0
     - write the REGISTER_ACK deadline of a placed ACK grant
     - idle
     - sweeper decision on the LLID read in slot 3; push the deregister
       REGISTER whose MAC was read in slot 3
   * - 1
     - write for the MPCP message
     - write for a new registration
     - one MPCP message from the message FIFO
   * - 2
     - host read
     - host read
     - none
   * - 3
     - sweeper read
     - read the MAC of the next deregister REGISTER
     - host deregistration, quarantine release

The rules are these:

- The sweeper reads one LLID in slot 3 and decides in the next slot 0, so a
  pass over 256 LLIDs takes 1,024 cycles. No write reaches the last-seen RAM
  between its read and its decision, so there is no bypass. A refresh written
  in slot 1 is seen by every later sweep of that LLID.
- Every change of LLID state happens in slot 0, 1 or 3, at most one per
  cycle, so the free list, the quarantine FIFO and the REGISTER FIFO each take
  at most one push per cycle. When a sweep, a message, a host write and a
  REGISTER_REQ meet on one LLID in one rotation, their effects apply in slot
  order: the sweep, then the message, then the host deregistration. The first
  one to deregister wins, and the LLID is deregistered once. A REPORT that
  meets a sweep which has just deregistered its LLID is ignored. A
  REGISTER_REQ takes the head of the free list, which never holds a live
  LLID, so it cannot meet the others on one LLID.
- A host read of ONU_MAC_LO, ONU_MAC_HI or LAST_SEEN is issued in slot 2 and
  answered in slot 3, and it sees every write of earlier slots. A request is
  answered at most 4 cycles after it is first offered. LLID_STATE is answered
  in the same slot from the state flops of slot 2.
- A message waits in slot 1 only when it is a REGISTER_REQ that finds the
  REGISTER FIFO full or four registrations still waiting for their ACK
  grant. Every other message is taken in its first slot 1.
- A deregistration puts the LLID in the quarantine FIFO with its release
  time. The deregister REGISTER is built in FIFO order from the MAC read in
  slot 3, and it is pushed in slot 0 only when the REGISTER FIFO had room in
  slot 3. The head of the quarantine FIFO is released in slot 3 once its
  REGISTER has been queued and its release time has passed, so the MAC is
  never rewritten before it is read.

Times in the last-seen RAM are in units of 4,096 TQ (``localTime[27:12]``).
A REGISTERED LLID holds the time of its latest REPORT, REGISTER_REQ or
REGISTER_ACK. A REGISTERING LLID holds its REGISTER_ACK deadline: the
REGISTER_REQ time plus ``O / 4096 + 2`` units until the ACK grant
is placed, then ``(stop + 1000) >> 12`` from the placed window's end, or
``(stop + 3000) >> 12`` for an LLID of 1.25 Gb/s. A
QUARANTINE or FREE LLID keeps its last value. ``O`` is the timeout that
discovery applies, ``min(ONU_TIMEOUT, 2^27 - 2^14)`` (interface
specification, Registers). The unit testbench in ``dv/unit/disc`` checks the
three rules below against their unit boundaries, within one sweeper pass.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event
     - rule
   * - MPCP timeout
     - deregistered when ``now - LAST_SEEN`` exceeds ``O / 4096 + 1`` units,
       which is later than ``O`` and at most 13,200 TQ later than it
   * - missing REGISTER_ACK
     - deregistered at the first sweep with ``localTime[27:12]`` past the
       deadline, between 1,000 and 9,100 TQ after the window's end (3,000
       and 11,100 TQ for an LLID of 1.25 Gb/s)
   * - quarantine release
     - at the first slot 3 with ``now`` at or past
       ``((t + max(min(i_horizon, 2^27 - 2^14), O) + 6400) >> 12) + 1``
       units, ``t`` the deregistration time, once the LLID reaches the head
       of the FIFO

Findings
--------

Each finding is a rule that the specification now states. The variant breaks
the rule in the model, and ``make model`` requires it to fail.

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - rule
     - what fails without it
     - variant
   * - Quarantine lasts at least the ONU timeout.
     - The deregister REGISTER is lost, the LLID is released and reissued,
       and the first ONU still holds it until its own timeout.
     - ``short_quarantine_timeout``
   * - Quarantine lasts at least the schedule horizon.
     - A window placed for the old owner is still pending when the LLID has
       a new owner, so a burst or a missed-burst report in it is charged to
       the new owner.
     - ``short_quarantine_horizon``
   * - Discovery stays closed for the ONU timeout after the OLT's reset.
     - An ONU registered before the reset still holds its LLID when the same
       LLID is handed to the other ONU.
     - ``short_reset_hold``
   * - A queued unicast GATE is not sent once its LLID is neither
       REGISTERING nor REGISTERED.
     - The GATE reaches an ONU whose deregister REGISTER was lost, restarts
       its timeout, and the ONU outlives the quarantine.
     - ``no_gate_filter``
   * - The REGISTER_ACK grant is asked for only after the REGISTER has left.
     - The GATE overtakes a REGISTER that is still being built, and the ONU
       ignores it.
     - ``early_ack_grant``
   * - The sweeper decides in the slot after its read, where no write lands.
     - Reading in slot 0 meets the ACK deadline write on the port, and a
       decision in slot 1 uses data that the message write has replaced.
     - ``sweep_read_slot0``
   * - A quarantined LLID is released only after its deregister REGISTER is
       queued.
     - The LLID is released and reused while its REGISTER is still owed, and
       the REGISTER would carry the new owner's MAC.
     - ``release_before_build``

Decisions
---------

These choices were made while writing the models. Each is part of the
specification.

- Upstream bursts can be lost, like downstream frames, because collisions
  and uncorrectable codewords lose them.
- An ONU ignores a deregister REGISTER whose assigned port is not its own
  LLID. A stale deregister for an earlier registration of the same MAC then
  does no harm.
- An ONU that sends a deregister REGISTER_REQ drops its LLID at once. The OLT
  deregisters on receipt, or the MPCP timeout does it if the request is lost.
- The ONU's timeout restarts only on a GATE for its own LLID. A discovery GATE
  or a data frame does not restart it.
- A REGISTER that is already queued still leaves when its LLID is
  deregistered meanwhile, and the deregister REGISTER follows it.
- The OLT cannot search the MAC RAM, so a REGISTER_REQ from an ONU that the
  OLT still holds registered gets a new LLID. The old LLID times out.
- ``O`` must cover the ONUs' own timeout plus the downstream delay, because
  the model relies on the OLT's quarantine and reset hold outlasting every
  ONU that may still hold the LLID.
- A REGISTER_REQ that arrives during the reset hold is dropped without a
  REGISTER.
- A REGISTER_ACK with the refuse flag, or whose echoed port is not the
  LLID, deregisters a REGISTERING LLID. Any REGISTER_ACK for an LLID in
  another state is ignored.

Test cases
----------

Each variant's counterexample, and each pipeline meeting, is a case for the
top-level tests. The run times of ``make model`` follow them.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - case
     - steps
     - check
   * - ``disc_lost_dereg``
     - Register ONU A. Deregister it by a host write while dropping its
       deregister REGISTER in the ONU model. Keep A's own timer running.
       Register ONU B as soon as discovery lets it.
     - B never receives A's LLID before A's timeout has expired; no LLID has
       two owners.
   * - ``disc_dereg_in_flight``
     - Register A, queue a host grant far ahead (near the horizon), then
       deregister A with its REGISTER delivered. Register B.
     - B's LLID differs from A's until A's last window has passed; no burst
       in A's old window is accepted.
   * - ``disc_reset_hold``
     - Register A and B, pulse ``i_rst_n`` in mid-traffic without resetting
       the ONU models, write ``ONU_TIMEOUT`` again while STATUS.DISC_HOLD
       reads 1, then keep discovery enabled.
     - STATUS.DISC_HOLD stays set and no discovery GATE leaves for
       ``O`` + 6,400 TQ after the sweep; no LLID has two owners.
   * - ``disc_gate_after_dereg``
     - Fill the GATE FIFO with host grants for A, then deregister A while its
       deregister REGISTER is dropped.
     - No unicast GATE for A's LLID leaves after the deregistration
       (DS_GATE_CANCEL counts them); A times out.
   * - ``disc_ack_grant_order``
     - Two ONUs answer one discovery window back to back while the GATE FIFO
       is busy.
     - Each REGISTER_ACK grant's GATE leaves after that ONU's REGISTER.
   * - ``disc_missing_ack``
     - Drop the REGISTER in one run, the ACK grant's GATE in another and the
       REGISTER_ACK in a third.
     - The LLID is deregistered after the window's end plus 1,000 TQ and
       within the table bound, and returns to the free list after the
       quarantine.
   * - ``disc_sweep_meets_report``
     - Let an LLID reach its timeout so that a REPORT arrives in the same
       rotation as its sweep, both in the rotation before and in the one after.
     - The LLID is deregistered exactly once, or stays REGISTERED, as the slot
       order gives; one deregister REGISTER at most.
   * - ``disc_host_meets_sweep``
     - Host deregistration of an LLID in the rotation where the sweeper
       deregisters it, and in the rotation where its REGISTER_ACK arrives.
     - One deregistration, one deregister REGISTER, DEREG counted once.
   * - ``disc_host_window``
     - Read ONU_MAC and LAST_SEEN of LLIDs under full MPCP traffic and during
       REGISTER_REQ bursts.
     - Every read completes within 8 wait states and returns the value written
       by the latest earlier message.
   * - ``disc_deny``
     - Register 256 LLIDs, then send one more REGISTER_REQ.
     - A REGISTER with the deny flag goes back and DENY is counted.
   * - ``disc_onu_dereg``
     - An ONU sends a deregister REGISTER_REQ in its grant, once delivered and
       once lost.
     - Delivered, the LLID is deregistered at once; lost, the MPCP timeout
       deregisters it.

Run times
---------

One run of ``make model`` on the development machine (8 cores, shared with
other jobs) took 5 minutes in all. Each figure is the verifier alone.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - run
     - states
     - time
     - result
   * - ``mpcp_reg``
     - 627,500
     - 37 s
     - no error
   * - ``mpcp_reg_horizon`` (horizon 3, timeout 2)
     - 2,026,958
     - 122 s
     - no error
   * - ``mpcp_reg_no_reset``
     - 144,361
     - 7 s
     - no error
   * - ``llid_pipe``
     - 11,655,828
     - 54 s
     - no error
   * - each variant
     - under 50,000
     - 1 s or less
     - error, as required
