.. ============================================================================
.. design_review.rst  Review findings on the plan and their fixes
.. ============================================================================

==========================
Kashan-HNF Design Review
==========================

1 Findings on the plan
======================

The plan was reviewed before design work by working concrete cases through
it, recomputing its budgets, and reporting only faults that could be shown.
Each finding below was fixed in the plan before the RTL was written. IDs
beginning with L concern limits, errors and mode changes, O ordinary
operation and B budgets. The last column names the top-level tests
(module and test) and the runs that cover each case.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - L1
     - A double-bit error drops an entry of a full set whose tag is then
       unknown. Snooping only the looked-up line leaves the lost line's UD
       holder in place, and a later ReadUnique of it reads stale memory.
     - high
     - Per-bank table of damaged sets. A miss in a damaged set snoops every
       connected RN-F with an invalidating snoop and no forward, sweeps
       included. Correctable errors replay from the corrected row in the
       bypass, because re-reading a stuck bit loops.
     - ``make test-sf``. ``test_model_cases.DoubleBitOnOwnEntry``,
       ``test_sf_errors.DoubleBitDamagedSet`` and ``StuckBitCorrected``.
       Sweeps repair rows as lookups do, but no test injects an error into
       a swept row.
   * - L2, O1
     - A speculative read returns while its flow is undecided or has no
       buffer. The beat sits in the SN-F port, blocks every later beat, and
       the flows holding buffers wait behind it. With a full victim buffer,
       back-invalidation writes also find every slot taken by reads.
     - high
     - kh_mem never holds data without a destination and drops it for a
       fresh read. Atomics allocate buffers before their speculative read.
       Four slots per SN-F port are kept for writes.
     - ``test_review_cases.ReadConfirmedBetweenBeats`` and
       ``BackInvalidationWritesUnderReads``,
       ``test_crossings.SpeculativeReadRace``,
       ``test_atomics.SpeculativeRaceNear``, ``make model``
   * - L3, O4
     - The start of a back-invalidation and a line hand-over are decided in
       different units in one cycle. A waiter becomes active on the victim
       line, misses and reads memory while the holder still has dirty data.
     - high
     - The victim enters the CAM in its eviction cycle and becomes owner
       or is placed directly behind the owner. One hand-over arbiter in
       kh_pocq. Only that owner, before its lookup, may take the victim
       back.
     - ``test_review_cases.VictimMeetsWaiter``,
       ``test_model_cases.VictimBufferFullTakeBack``,
       ``test_crossings.CopyBackCrossedByBackInvalidation``,
       ``make test-pocq``, ``make model``
   * - L4
     - A near AtomicStore with CompDBIDResp reads InitialData with DERR and
       no poison and writes NewData as clean. Errors on CopyBack and
       back-invalidation writes are lost.
     - high
     - DERR data poisons every chunk it contributes to. SN-F errors after
       the requester's completion are logged with the address and raise
       the interrupt.
     - ``test_snoop_errors.SnoopDataDerr``,
       ``test_data_errors.DerrAndRespErr`` and
       ``BackInvalidationWriteError``, ``test_atomics.PoisonAndDerr``,
       ``make test-amo``, ``test_errlog.InterruptCauses``.
   * - L5
     - A reset in mid-traffic leaves RN-F 0 with stale REQ credits, waiting
       for SNP credits that never return. After reset it overflows an
       ingress FIFO or hangs.
     - high
     - A home-node reset is a link abort and partners zero their credits
       and abandon their transactions. The Q-Channel accepts only with every
       link stopped and its credits returned, and acknowledges no
       activation while quiesced.
     - ``test_reset.ResetMidTraffic`` and ``ResetDropsSyscoack``,
       ``test_power_qchannel.AcceptWhenIdle``, ``ActivationWhileQuiesced``
       and ``ResetWhileQuiesced``.
   * - O2
     - RN-F 0 holds a line dirty after its CleanUnique. RN-F 1's
       CleanUnique snoops it, receives the dirty data and drops it. A
       declined SnpOnceFwd loses data in the same way.
     - high
     - A flow that snoops a U holder owns a buffer first. Passed-dirty data
       goes to memory and the entry waits for its Comp, unless the data is
       handed to the requester as UD.
     - ``test_review_cases.CleanUniqueTakesDirtyData``,
       ``test_flows.ReadOnceMissSharedOwned`` and ``CacheMaintenance``.
       ``test_dct.OwnerDeclines`` and ``CopyBackCrossesForward`` for the
       declined SnpOnceFwd.
   * - O3
     - A CleanUnique releases without CompAck, and the next ReadShared's
       snoop overtakes the Comp still in RN-F 0's egress. RN-F 0 upgrades
       after the snoop and RN-F 2 keeps a stale SC copy. A ReadNoSnp with
       ExpCompAck clear never releases.
     - high
     - CompAck is expected from ExpCompAck and required on the six reads
       and upgrades. Its absence is a logged protocol error. The line is
       held until CompAck.
     - ``test_review_cases.CleanUniqueCompHeld`` and
       ``ReadsWithoutCompAckRelease``,
       ``test_model_cases.CompDataHeldBeforeCompAck``,
       ``test_protocol.MissingCompAck``, ``make test-pocq``
   * - O5
     - A slow RN-I with no DAT credit at the head of an SN-F port stalls
       every later beat of that port.
     - medium
     - Two-beat egress FIFO per RN DAT port, and RN ports must accept data
       independently of other channels. The residual delay behind a slow
       consumer is accepted as a known limitation.
     - ``test_review_cases.SlowReaderNoDatCredit``,
       ``test_slow_consumer.SlowRniHoldsDatCredits`` and
       ``SlowRniDatCredits``
   * - B1
     - With the tracker saturated every fresh request is retried and comes
       back credited, so each line costs two admission slots and bandwidth
       falls to 50%.
     - high
     - RetryAck has its own picker and takes no allocation slot. High
       reserve of 4 by default.
     - ``test_retry.RetryFairnessFullTracker``,
       ``test_bandwidth.ReadBandwidth`` (85.7% against the 85% target)
   * - B2
     - In steady state every read brings an Evict or CopyBack, about 1.7
       requests per cycle against one admission per cycle, so bandwidth
       falls to 50%.
     - high
     - Two admission lanes with two CAM search ports. Lane 1 takes
       CopyBacks and dataless upgrades.
     - ``test_bandwidth.ReadBandwidth`` (85.7% against the 85% target)
   * - B3
     - A single-owner hit reaches its snoop in 9 cycles through the entry
       state, the buffer grant and the kh_snp grant.
     - high
     - The lookup result drives kh_snp directly with priority, and the
       buffer is bound in the same cycle.
     - ``test_latency.LatencySingleOwnerHit`` (7 cycles)
   * - B4
     - Disconnect and way-shutdown sweeps and a final WriteBackFull's
       memory write keep enables high long after the last Comp.
     - high
     - A completion is the last message of any transaction at any port,
       the SN-F Comp of a write included, and a sweep's end counts. Entry
       enables are high only when state can change.
     - ``test_review_cases.IdleAfterFinalWriteBack`` and the idle check
       that ends every top-level test. The end of a sweep is the
       ``sweep_done`` event (section 13.1 of the interface specification).
       ``test_power_disconnect`` and ``test_power_ways`` run disconnects
       and way changes and end with the same idle check. The testbench
       takes SYSCOACK rising as the end of a clean-up sweep and does not
       read ``sweep_done`` yet.
   * - B5
     - The SF L2 stage (bypass, compare, select, new state, encode, merge)
       takes about 2.7 ns against a 2.78 ns cycle.
     - medium
     - Encode and merge moved to L3. Free-way and victim choice run in
       parallel with the compare. After synthesis, the bypass choice, the
       changed-way select, the tree and occupancy updates and the
       victim-buffer writes were moved off the L2 path (microarchitecture
       section 13.3).
     - ``make synth``: the L2 decision through the shared victim grant has
       68 ps of slack in the full build
       and misses by 10 ps in the reduced build

2 Further cases
===============

A second reading of the plan found the cases below. Each held for the plan,
and the rule that settles it is part of the specification.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - One set is full and its bank queue backlogged. Sixteen misses evict
       V1 to V16, each placed behind its own reader T1 to T16, and the
       victim buffer fills. Each T takes its victim back, finds the way
       reused, needs a victim itself and is replayed while the buffer is
       full. Nothing can move.
     - high
     - A lookup that takes back a victim places its own eviction in that
       same victim-buffer entry in the same cycle, so it never needs a free
       entry.
     - ``test_model_cases.VictimBufferFullTakeBack``,
       ``make test-sf``, ``make model``
   * - C2
     - Sustained high-class load keeps the free count near zero, and a
       low-class read is retried. Its credit needs more free entries than
       the reserve, which never happens, so it never completes while the
       load lasts.
     - high
     - The reserve caps the entries the low class may hold. Every N-th
       freed entry goes to a waiting or owed low-class request.
     - ``test_retry.LowClassNotStarved``
   * - C3
     - Only the home node is reset while RN-F 0 holds a line UD. The filter
       is cleared, RN-F 0 reconnects with the line, and RN-F 1 later reads
       it from memory as UC. Two RN-Fs hold it unique.
     - high
     - SYSCOACK is low in reset. An RN-F that sees it fall while SYSCOREQ
       is high invalidates its cache, losing dirty data, and lowers
       SYSCOREQ before reconnecting.
     - ``test_reset.ResetDropsSyscoack``, ``make model``
   * - C4
     - RN-F 0 holds a line UD with value 5, memory holds 1, and RN-F 0 sends
       AtomicLoad add 1. With the requester left out of the targets nothing
       is snooped, 1 is returned and 2 written, and RN-F 0's later
       WriteBackFull overwrites it with 5.
     - high
     - Atomics snoop every holder, the requester included, and an RN-F
       answers a snoop while its own atomic to the line is outstanding.
     - ``test_atomics.OwnDirtyLine``, ``make model``
   * - C5
     - A lookup detects a double-bit error in the entry of its own line,
       held UD by RN-F 0. Treated as a plain miss, it gives RN-F 1 stale
       data as UC, and the new entry then hides RN-F 0's copy.
     - high
     - The detecting lookup is itself a damaged-set miss unless it hits a
       correct entry.
     - ``test_model_cases.DoubleBitOnOwnEntry``,
       ``test_sf_errors.DoubleBitDamagedSet``, ``make test-sf``,
       ``make model``
   * - C6
     - A read's first memory beat is dropped while its flow is undecided,
       and the flow confirms it before the second beat. A fresh read then
       delivers three beats, and relying on the confirmation delivers one.
     - high
     - kh_mem decides once per read at its first beat. A confirmation that
       arrives after a dropped first beat is answered "dropped", and the
       flow issues a fresh, decided read.
     - ``test_review_cases.ReadConfirmedBetweenBeats``,
       ``test_crossings.SpeculativeReadRace``

3 Findings on early credit grants
=================================

The change that grants protocol credits against closing tracker entries was
reviewed before its RTL was written. The findings below were taken into the
design as shown. IDs begin with R.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - R1
     - An entry counted as closing while its Comp is still to be sent waits
       for the requester's RSP link credits. RN-I 8 withholds them with a
       completion pending while RN-F 0 to 7 fill the tracker. A PCrdGrant
       is given against RN-I 8's entry, and the credited resend of RN-F 1
       then blocks RN-F 1's REQ queue until RN-I 8 returns a credit.
     - major
     - An entry is closing only once every flit to its requester has left
       (Comp sent, last CompData beat taken by the egress, buffer send
       done), so only the CompAck remains, which the home node always
       accepts.
     - Tracker unit testbench (``comp_ack_wait``, closing count),
       ``test_slow_consumer``
   * - R2
     - A credited resend now waits for some requester's CompAck. An RN that
       never sends a required CompAck stalls the credited resends of other
       ports, where before the stall stayed with its own entries.
     - minor
     - Stated in interface section 5.4. No bound is asserted in the RTL,
       because the wait is the CompAck delay of the requesters and the
       home node does not bound it.
     - ``test_retry``
   * - R3
     - Free entries less granted credits can now be negative. Wrapped
       unsigned, it would admit fresh requests into reserved entries.
     - minor
     - The budgets are signed and clamped at zero. ``a_fresh_beyond_credits``
       in kh_admit checks that a fresh allocation is made only while free
       entries exceed the granted credits, and ``a_reserved_backed`` that
       every credit is backed by a free or closing entry.
     - ``test_retry``, ``test_random``, ``test_bandwidth``
   * - R4
     - The low-grant period counts freed entries. A grant made against a
       closing entry could be counted at the grant or at the free.
     - minor
     - It is counted when the entry frees, as before, so the low class keeps
       its share of freed entries (architecture section 6).
     - ``test_retry.LowClassNotStarved``
   * - R5
     - An Evict has no CompAck, so it would become closing only in the
       cycle it frees.
     - check
     - Evicts are not counted as closing. Their Comp is instead sent beside
       the lookup, which shortens the time they hold an entry.
     - ``test_bandwidth.ReadBandwidth``, tracker unit testbench (``evict``)

4 Findings on forwarding, exclusives and power
==============================================

Direct cache transfer, the exclusive monitor with ordered streams and the
power manager were reviewed after their RTL was written, from the
specification and the microarchitecture. IDs begin with X for exclusives,
D for forwarding and ordered reads and P for power. Findings without a fix
are listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - X1
     - An exclusive ReadShared meets a line that another RN-F holds UD.
       The read is forwarded, and the owner's CompData reaches the
       requester unchanged with ``resp_err`` OK, so the exclusive read ends
       without EXOK.
     - high
     - An exclusive read is never forwarded. Its data is sent by the home
       node, which adds EXOK (interface section 6.8).
     - ``test_exclusive.ExclusiveReadFromDirtyOwner``
   * - P1
     - A lookup decided in the cycle in which a node's SYSCOREQ is first
       seen low still counts the node. In the next cycle the snoop unit
       masks the group's targets with the connected set, so the node is
       not snooped, and the flow goes on without its answer. The node
       holds no line by then, so no data is lost.
     - low
     - The snoop unit no longer masks targets. The tracker reports every
       node that a lookup result or a waiting snoop names, and the node
       stays in DRAIN until that snoop has been answered.
     - ``make test-pocq`` (pending check on every result and snoop)
   * - D1
     - An ordered ReadOnce from an RN-I whose RSP credits are short for a
       few cycles is forwarded by a U owner. The forwarded data reaches the
       RN-I before its ReadReceipt.
     - low
     - Not fixed. The ordering of section 6.12 holds for memory data only.
     - none
   * - D2
     - A SnpOnceFwd that crosses the owner's WriteBackFull leaves the owner
       in UD. The CopyBack then carries UD data, which must be written,
       while section 6.8 said it completes with data in state I.
     - low
     - The statement is limited to SnpUniqueFwd and SnpNotSharedDirtyFwd.
     - none
   * - P2
     - The Q-Channel accepts while an APB write to ``SF_WAY_CTRL`` or a
       SYSCOREQ change starts a way change or a clean-up sweep, whose
       back-invalidations then wait behind stopped links.
     - low
     - No sweep starts while the node is stopping or quiesced. The waiting
       request holds ``o_qactive`` high (interface section 9.4).
     - ``test_power_qchannel.WayChangeWhileQuiesced``
   * - D3
     - CompData from an RN-F that no forward asked for is passed to its
       ``tgt_id`` instead of being dropped and logged, and it takes room
       reserved for another forward.
     - low
     - Fixed. kh_link keeps the outstanding forwards of each requester from
       the forwarding snoops it sends, drops a CompData beat that matches
       none on arrival and logs it as ``EVT_ERR_STRAY_DAT`` (interface
       sections 6.8 and 11.1).
     - ``make test-link`` checks the forward slots against a model with
       stray beats, declines, shared requesters and a third forward sent
       beside two half-done ones; ``test_dct`` passes
       with the check in place. No top-level test yet sends a stray
       CompData.

5 Findings on clock gates
=========================

The clock-gate scheme was reviewed after the gates were placed, from the
specification, the microarchitecture and the gate wrapper. IDs begin with G.
Findings without a fix are listed in the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - G1
     - Reset is held for one edge in mid-traffic. Its path into the gate
       enables was a false path, so after the clock tree a gate could miss
       the edge, and the registers behind it (a receive link in RUN, a
       tracker entry still valid) would stay out of reset.
     - high
     - The false path now ends at register data pins only, so the reset
       into every gate enable is timed (microarchitecture section 13).
     - ``make synth`` (reset paths into the enables reported)
   * - G2
     - A victim context's enable stays high after its back-invalidation.
       The victim-context enables were not among the observed nets, so the
       idle check and ``CNT_CG_TRK`` did not see them.
     - low
     - ``cg_en_trk`` now holds the victim contexts' enables after the
       entries' (interface section 13.1), so the idle check and
       ``CNT_CG_TRK`` cover them.
     - every test (idle check), ``test_counters``
   * - G3
     - The clock starts high at power-up with reset low for one edge. The
       gates' latches are unknown until the first low phase, so that edge
       does not reach the gated registers.
     - low
     - The specification requires the first reset edge after power-up to
       follow a low phase of the clock, the testbench clocks start low, and
       the gate asserts that its enable is known at every edge.
     - every test (``a_enable_known``)
   * - G4
     - After the clock tree is built, an enable must arrive earlier by the
       gate's insertion delay. The line-buffer enables already miss from
       the SF lookup result, and one ingress gate drives every receive
       FIFO, so it is open whenever any port receives a flit.
     - low
     - Not fixed. Layout has not been run, and the ingress gate is not
       split per port.
     - none
   * - G5
     - The exclusive monitor's 64 line registers and valid bits were clocked
       every idle cycle.
     - low
     - kh_excl has its own gate, with its enable as bit 11 of
       ``cg_en_pipe``. The registers that stay on the free clock are listed
       with the reason (microarchitecture section 10).
     - ``dv/mutants/gating.tsv`` G15 and G20, ``make test-excl``
       (``request_after_long_idle``), every test (idle check)
   * - G6
     - The idle window is not checked while quiesced, after a clean
       back-invalidation, or after a stray flit, because no completion
       starts it.
     - check
     - The quiesced case is checked by the Q-Channel tests. The others are
       left to the per-test idle check.
     - ``test_power_qchannel.AcceptWhenIdle``,
       ``test_power_qchannel.WayChangeWhileQuiesced``
   * - G7
     - The gates' test enable is tied low inside each unit, so scan
       insertion must reach every gate.
     - check
     - The specification states that the design has no scan mode.
     - none
   * - G8
     - Which view of the gate each step reads was not stated.
     - minor
     - Lint and simulation read the latch model, the elaboration check
       keeps the wrapper as a black box, and synthesis maps it to the
       cell (``tools/README.rst``).
     - ``make lint``, ``make elab``, ``make synth``
   * - G9
     - The documents placed kh_mem's parking RAM behind its port's gate
       while stating that the RAMs keep the free clock, and gave kh_pwr the
       clock-gate enables.
     - minor
     - Both statements corrected. The parking RAM's write is covered by
       the port's hold assertion.
     - ``dv/mutants/gating.tsv`` G14
   * - G10
     - One hand-picked enable term per unit shows that the hold assertions
       can fail, not that every term is needed or present.
     - minor
     - The documents say so. A formal proof of the hold properties is not
       done.
     - none

6 Findings on the timing, gating and isolation changes
=======================================================

The changes that close timing at synthesis (lookups carrying the snoop
plan, the registered direct snoop, output and input registers between
units), the new clock gates, requester isolation of line-buffer data, the
recount of the SF occupancy and the dropping of stray CompData were reviewed
by a reviewer who had no part in them, from the requirements and the
documents as the designers had written them. The review was made while the
RTL was being written, not before it. IDs begin with T.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - T1
     - A victim whose only holder disconnects is not named by the pending
       snoop targets, so the node leaves DRAIN and the back-invalidation
       later snoops a node that is OFF and need not answer. The line stays
       locked.
     - high
     - A victim waiting behind its owner was already pending. The hole was
       one cycle long: a victim arriving in the cycle its node enters DRAIN.
       The pending targets now include the presence of an arriving victim.
     - tracker unit testbench (``make test-pocq``, check that every victim's
       presence is pending)
   * - T2
     - Forward places return to the tracker one beat at a time, while the
       link frees a forward slot only after the second beat and has two
       slots per requester. Two forwards with their first beats gone let a
       third be decided with no slot free, so its data is dropped as stray.
     - high
     - Each requester now has four forward slots, one per place of its
       forward FIFO, so a slot is free whenever the tracker finds room.
     - ``make test-link`` (a third forward beside two half-done ones)
   * - T3
     - The exclusive monitor's gate enable came from its own registers
       alone, so a request presented while the gate was closed would never
       be loaded.
     - check
     - Not a fault. The enable also takes the incoming request valid, which
       opens the gate, and the request valid bit is reset.
     - ``make test-excl`` (a request after a long idle period), gating row
       of the request term
   * - T4
     - A registered direct snoop held by a full snoop queue could lose its
       line buffer to an engine allocation in the next cycle.
     - check
     - Not a fault. The buffer allocation leaves at the next cycle whatever
       the snoop unit's ready, the direct register has first place at the
       buffer arbiter, and the room decided a cycle earlier allows for an
       engine allocation of three buffers.
     - ``a_direct_buffer_granted``, tracker unit case
       ``direct_snoop_not_taken``
   * - T5
     - A send held in the tracker's output register is not counted in the
       per-port room, so two sends to a held port could pass the check.
     - check
     - Not a fault. The arbiter passes over the port of the send held in
       its own register until kh_dbuf accepts it, and kh_dbuf counts the
       send from the cycle after.
     - ``test_slow_consumer.SlowRniLineBufferIsolation``
   * - T6
     - A counter clear written while the block is idle is applied a cycle
       later, when the register block's gate is closed.
     - check
     - Not a fault. The clear acts on the counters in its access cycle,
       which the registered write decode holds the gate open for. The
       registered copy that stops counting for one cycle is behind the count
       gate, whose enable takes that copy as a term.
     - ``test_counters``, ``make test-regs``
   * - T7
     - The branches gave ``cg_en_pipe`` bits 12 and 13 three meanings, and
       their lists of registers left on the free clock disagreed.
     - minor
     - Bits 12 to 16 are assigned once (interface section 13.1) and the
       lists merged (microarchitecture section 10).
     - every test (idle check)
   * - T8
     - The specification still said the non-forwarding snoop is sent when
       another snoop held the direct path, while the design sends the same
       forwarding snoop through the flow engine.
     - minor
     - Interface section 6.8 now says when the non-forwarding snoop is
       chosen, and that a forward once chosen is always sent.
     - ``test_dct``
   * - T9
     - The cycle table of microarchitecture section 4 showed the forwarding
       snoop a cycle earlier than measured.
     - minor
     - The lookup leaves its entry in cycle 3, not 2. The table now ends
       with the snoop in cycle 8, the limit, with no margin.
     - ``test_latency.LatencySingleOwnerHit``
   * - T10
     - Counting an entry as closing earlier, to pay back read bandwidth,
       was planned but written nowhere, and would weaken the bound on a
       credited resend's wait (interface section 5.4).
     - minor
     - Not made. The read bandwidth target is met on ten seeds without it,
       and section 5.4 is unchanged.
     - ``make bandwidth-seeds``

7 Findings on admission from ingress-time fields
================================================

The design that checks and classifies each request as its REQ flit enters
the link, and keeps two head slots ahead of a one-entry ring in each RN
request buffer, was reviewed before its RTL by a reviewer who had no part
in it, from the requirements and the documents. Each case was worked
through cycle by cycle. The buffer was also compared with the head register
and ring it replaces in a cycle model of both, over 2,000 random sequences
of arrivals, credits and readies at ``DEPTH`` 3 to 6, which gave the same
flit in the same cycle and the same credit offers in every cycle. The model
was a review aid and is not kept in the tree. IDs begin with A.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - A1
     - The new threshold rule has no test, and the testbench would fail the
       design that meets it. With the tracker full and ``QOS_HIGH_MIN`` 8,
       a port holds three ReadShared of ``qos`` 5 in its request buffer,
       and the threshold is then written to 4. The queued requests are
       retried with ``pcrd_type`` 0, as interface section 5.3 now requires,
       but the RN model checks a RetryAck against the threshold it holds
       when the RetryAck arrives (4), expects class 1 and reports an error.
       A design that still classifies at admission returns class 1 and
       passes.
     - medium
     - The testbench keeps the threshold by cycle, taking a written value
       from the cycle after the write's access phase, and checks each
       RetryAck against the value in the cycle its flit was valid at the
       port. The test below is added with the RTL.
     - ``test_regs.QosThresholdAtArrival``: SN-F latency 150 keeps the
       tracker full while every RN-F keeps three ``qos`` 5 reads queued,
       and ``QOS_HIGH_MIN`` goes from 8 to 4 under that load. Expected:
       class 0 on every RetryAck for a flit valid up to the access phase,
       class 1 after it. A design classifying at admission gives class 1
       for the queued flits.
   * - A2
     - The receive-link proofs run the request buffer at 4 credits only
       (``LINK_CREDITS``), where the ring has two entries and pointers. The
       RN REQ buffer has 3, and its one ring entry has no pointers, so that
       branch of the buffer is never elaborated by a proof. No property
       checks that flits leave in arrival order, and the two invariants of
       microarchitecture section 3 are assertions only. Note that a fill
       from the ring in the same cycle as a push into the ring can only
       happen with 4 or more credits, so the proof at 4 is still needed.
     - minor
     - Run the receive-link harness at 3 and 4 credits, and add an
       ``order`` property (every flit taken on a credit leaves once, in
       arrival order) with the two invariants as proved properties. Order
       within a port is implied but not stated by interface section 5.5,
       so no top-level test is proposed.
     - ``make formal``, ``kh_link_rx_chan`` credit_bound, credit_return
       and a new order property at 3 and 4 credits
   * - A3
     - Interface section 10.3 still said that every configuration change
       takes effect from the cycle after the write, which the new
       ``QOS_HIGH_MIN`` row contradicts for requests already queued.
     - minor
     - Corrected in the same commit. The sentence now defers to the table
       of changes under traffic.
     - ``test_regs.QosThresholdAtArrival`` (A1)
   * - A4
     - Gating row G22 drops the busy term of the REQ channel enable and
       expects the hold assertion ``a_cg_hold_head`` of the buffer being
       replaced.
     - minor
     - The hold assertion of the new buffer keeps that label, or the row
       changes with the RTL. The new assertion must also cover the slot
       valid bits, both older-slot registers and the ring count.
     - ``make mutants``, row G22
   * - A5
     - A pop and an arrival in one cycle with 0, 1, 2 and 3 flits held.
     - check
     - Not a fault. With none held no pop is possible, and the flit goes
       to slot ``older_r``. With one or two held it goes to the free slot
       or the ring, and the older-slot register moves to the next flit.
       With three held no credit is out, so no flit can arrive. A ring
       entry is moved to the free slot in the cycle after the pop, before
       the other slot can be popped, so the older slot is never empty
       while a flit is held.
     - Cycle model above, and the order property of A2
   * - A6
     - Three credits out and the credit loop.
     - check
     - Not a fault. Moving the pop to the last gate of the offer gives the
       same offer as counting it in the sum. A pop in cycle t offers a
       credit in t + 1, its flit arrives in t + 2 and is popped in t + 3,
       so three credits carry one request a cycle.
     - ``test_bandwidth``, ``test_links``
   * - A7
     - Is the channel clock running in every cycle that fills a slot from
       the ring?
     - check
     - Not a fault. The ring holds a flit only while the older slot is
       valid, so ``count_r`` is at least 2 and ``o_busy`` opens the gate. A
       push is covered by the flit valid term, and a pop needs a valid
       slot. Both older-slot registers change only on a pop.
     - ``a_cg_hold_head``, row G22
   * - A8
     - A threshold write in the same cycle as an arrival, and while a
       retried request is owed a credit of the class it had.
     - check
     - Not a fault. The compare reads the register output, so a flit valid
       in the access phase takes the old class and one valid in the next
       cycle the new one, as interface sections 5.3 and 10.3 say. The owed
       class is recorded at the RetryAck and never read again from the
       threshold, and the resend takes the class of its ``pcrd_type``.
     - ``test_regs.QosThresholdAtArrival`` (A1), ``test_retry``
   * - A9
     - A credited resend whose ``pcrd_type`` disagrees with its ``qos``,
       and an illegal request at the head.
     - check
     - Not a fault. ``high`` is ``pcrd_type[0]`` and ``pcrd_ok`` is
       ``pcrd_type[1]`` clear, as in the present admission, so the credit
       checked and spent is that of ``pcrd_type``. An illegal head is
       completed with ``EVT_ERR_BAD_REQ`` from the stored ``legal`` bit, and
       an illegal resend that holds a credit still spends it and returns
       its entry.
     - ``test_retry``, ``test_protocol``
   * - A10
     - Link deactivation and reset in mid-traffic with flits in the slots
       and the ring.
     - check
     - Not a fault. A credit return takes its credit and no slot. Flits
       sent in DEACTIVATE are stored and admitted as in RUN, and held flits
       stay after the link stops. Reset clears the valid bits, both
       older-slot registers, the ring pointers and the counts, and no flit or
       ingress bit is read without its valid bit.
     - ``test_reset``, ``test_links``
   * - A11
     - The lookup wait bound of interface section 13.1, the retry bound,
       the low-class token and both lanes taking requests in one cycle.
     - check
     - Not a fault. The lookup bound starts at ``trk_lkup_req``, after
       allocation, and no part of it changes. A port still presents one
       head, so the two lanes never take from one port in a cycle, and the
       resend room of lane 1, the token's low-class demand and the retry
       class read the same stored bits.
     - ``test_fairness``, ``test_retry``, ``test_random``
   * - A12
     - The timing claim, counted in gate levels from a stored bit to the
       pop.
     - check
     - Consistent, but not yet measured. The tag select, credit select and
       reject, lane and class masks, the twelve-port OR into the budget
       passes, the round-robin pick, the ready OR and the pop into the
       valid bits, older-slot registers, count and offer come to about 22
       to 26 levels. The old path also held the legality decode, the
       four-bit compare and the load of the 90-bit head register. The
       input side adds the checks and the compare after the 834 ps input
       delay, well inside the period. A synthesis trial of the two
       older-slot registers alone kept both, so the copy is not merged.
     - ``make synth CFG=reduced`` once the RTL is written

8 Findings on the tracker gate enables and the buffer count
============================================================

The design that forms each tracker entry's gate enable from the entry's own
registers, requests and registered events, and updates the direct snoop's
buffer count from registered take and free events (microarchitecture
sections 5, 10 and 13.3), was reviewed before its RTL by a reviewer who had
no part in it, from the specification and the release RTL. Each case was
worked through cycle by cycle against the flows of the specification. Runs
were made on copies of the tree that are not kept: E2 on the release RTL,
and the entry and victim enables as the design lists them, with an
assertion that every grant finds its enable high, in the clock-gate proofs
and the tests named in E1 and E9. IDs begin with E.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Test or run
   * - E1
     - The clock-gate proofs of the entry and the victim context
       (``kh_pocq_entry`` and ``kh_pocq_victim`` cg_hold, microarchitecture
       section 12.1) drive every grant freely and assume nothing, so with
       the grants out of the enable their induction step fails. The step
       found starts from an invalid entry that sees ``i_buf_gnt`` with
       every other input low. ``buf_held`` is set while every term of the
       new enable is low, because each request term needs ``valid``. The
       design names only the simulation assertion ``a_cg_gnt_open``.
     - medium
     - Each harness assumes that every grant left out of the enable arrives
       only with its term. The lookup, read, decision, write, buffer, free,
       send, response, error, atomic and monitor grants and the clear skip
       come with their request terms, the snoop grant and the forward
       choice with ``o_snp_pend``, the atomic done with ``amo_wait`` and
       the monitor result with ``excl_wait``. The victim's release, buffer,
       free, snoop, write and error grants come with its requests. These
       are rules that kh_pocq keeps, so ``a_cg_gnt_open`` checks them in
       every test, and section 12.1 states that the two proofs hold under
       them.
     - The two cg_hold proofs of ``dv/formal`` with the assumptions pass
       unbounded, and on a copy without them both fail by induction. An
       entry enable that read ``valid`` with its atomic and monitor wait
       flags also failed by induction, so those two terms read the flags
       alone. ``a_cg_gnt_open`` and one assertion per grant run in the
       tracker unit testbench and in every top-level test listed under E9.
   * - E2
     - The held-grant case of the design rests on ``a_held_request_kept``,
       which the response arbiters already break for an RN-I ordered write
       stream. Writes W0 (entry A) and W1 (entry B, behind A) of one stream
       have their DBIDResp, data and SN-F Comp while the RN-I holds its RSP
       credits. In cycle c one credit returns and A's Comp leaves. In c + 1
       A releases, and B, whose predecessor's Comp has gone, asks for its
       Comp and is held for the next credit. In c + 2 A is free and reports
       nothing done, while B's ``ord_pred_valid`` clears only in c + 3 from
       the ordering unit's registered release. B's ``o_rsp_req`` falls with
       its grant held, so the port's response valid drops before ready, and
       the Comp is offered again in c + 3. The new response term stays high
       and no state is lost, but the assertion that the design cites fires.
     - medium
     - The ordering unit reports a released predecessor as done in the
       cycle of its registered release (``release_r[pred]`` ORed into both
       the write and the Comp done flags). A follower's requests then never
       fall while its predecessor leaves. The write of the follower may go
       one cycle earlier, which is correct, because the predecessor has
       released.
     - Tracker unit case ``ordered_comp_held``: two ordered writes of one
       stream, the RN-I port's RSP ready low from the second DBIDResp,
       opened for one cycle after both SN-F Comps and low for two more.
       With the ordering unit of the release it fails (``a_rsp_held``,
       ``a_held_request_kept`` and ``a_grant_requested``), and with the fix
       it passes with its Comps in stream order, as do the other 58 cases
       on seeds 1 and 2 of both builds (``make test-pocq``).
   * - E3
     - Interface section 9.3 says an entry's enable is high only in cycles
       in which its state can change. The new enable is also high where no
       change is possible: the cycle after a monitor grant (the result
       comes two cycles after it), every ALU stage of a near atomic, a
       snoop waiting for its buffer, and an ordered write or Comp waiting
       for its predecessor. Microarchitecture section 5 was changed, the
       specification was not.
     - low
     - Section 9.3 is reworded with the RTL. The enable is high in every
       cycle in which the entry's state changes, and otherwise only while
       the entry asks for a grant or awaits an answer.
     - Idle check at the end of every case of ``make test-pocq`` and of
       every top-level test listed under E9
   * - E4
     - Gating rows G1 and G2 (entry) and G3 (victim) match text of the
       present enables (``i_comp_ack``, ``i_buf_gnt``, ``i_remove``). That
       text goes with the change, so the rows do not apply and
       ``make mutants`` fails them. Mutant rows M26, M27 and M29 (entry)
       and M64 (direct path) name lines that move if the new terms are
       declared above them.
     - low
     - G1 drops the CompAck term, G2 the buffer request term (a WriteNoSnp
       waiting for its buffer has no other term high) and G3 the victim's
       remove term, with the same labels. A new row drops the response term.
       The line numbers of the four mutant rows are checked with the RTL.
     - ``dv/mutants/gating.py`` rows G1 to G3 and G32 (the response term),
       each caught by ``a_cg_hold_state``. G3 was first missed, because the
       pending snoop term stayed high while a victim waited for its line.
       The victim enable takes its snoop request instead, which needs the
       line, and G3 is caught. ``dv/mutants/run.py``: M26, M29 and M64
       killed, M27 waived as before, each found at its drawn line. M27
       is now killed by the replay-tick cases of ``make test-pocq``.
   * - E5
     - The direct decision with the buffer count near its limit, and a
       direct path refused for good.
     - check
     - Not a fault. ``buf_used_r`` in cycle t holds the buffers in use at
       the start of t - 1, so the count plus the registered take less the
       registered free is the exact figure at the start of the decision
       cycle D. One allocation of at most three buffers is granted per
       cycle, and a direct allocation takes the place of any other, so at
       most 24 + 3 = 27 are in use in D + 1 and the direct buffer without
       the reserve is granted (at most 28 of 32 with 4 held back). With 24
       in use, an atomic allocated by the engine in D and a direct decision
       in D end at exactly 28. The figure is exact, so the path refuses
       only above 24 in use, as with the registered room bit, and returns
       with the first free that brings the count down. The free event
       never exceeds the count, so nothing wraps. Both event registers must
       be reset with the count, because a stale free event after a reset
       would wrap it and refuse the direct path until the next reset.
     - ``a_direct_buffer_granted``, ``a_buffers_counted``,
       ``a_free_counted`` and the take and free pick checks in
       ``make test-pocq``, ``test_dct`` and ``test_latency``. Tracker unit
       cases of ``make test-pocq``: ``direct_buffer_limit_atomic`` holds 24
       buffers, puts an atomic's allocation in the decision cycle and sees
       the direct buffer granted as the 28th, and
       ``direct_buffer_limit_refused`` sees the path refused with 25 in use
       and taken again after one free brings the count to 24. Both pass on
       seeds 1 and 2 of both builds.
   * - E6
     - Events that pass through the sender's own output logic: the memory
       port's pick of a dropped slot and the line buffers' round robin of
       sent events.
     - check
     - Not a fault. Both picks read only the sender's registers (the drop
       flags, the done register and the slot contexts, and the pending
       sent flags with the arbiter's pointer). No tracker grant, ready or
       count lies before them. The path is the pick, the context select and
       the 64 index compares. Should it come near the gate lead, the
       dropped-slot event can be registered in the port, because a dropped
       read keeps its slot until its event has left.
     - ``make synth``, both builds. The worst entry enable endpoints start
       at the line buffers' pending sent flags or the free list and have
       +560.4 ps (full) and +717.3 ps (reduced) of slack.
   * - E7
     - The per-entry 64:1 select of the registered release by
       ``ord_pred`` in the enable path.
     - check
     - Not a fault, and no new cost. The same select already feeds the
       entry's next state. It reads the ordering unit's release register
       with the entry's own ``ord_pred``, about six levels.
     - ``make synth``, both builds. No entry enable endpoint fails, and none
       is within 500 ps of failing.
   * - E8
     - The room compare made in the decision cycle from registers instead
       of a registered room bit.
     - check
     - Not a fault. The compare reads three registers and runs beside the
       result's bank pick, context decode and direct flags, so only the
       last AND of the decision follows it. A registered room bit would be
       formed from a count one cycle older and would have to allow for one
       more allocation, which lowers the direct limit from 24 to 21 in use.
     - ``make synth``, both builds, with no failing path into the count or
       the direct decision. ``test_dct`` (8 cases) and ``test_latency``
       (SF miss to ReadNoSnp 4 cycles, single-owner hit to its forwarding
       snoop 8 cycles) pass.
   * - E9
     - Release rules, wait-list hand-over, replay after a victim or a
       hazard, disconnect drain, exclusives, near and far atomics, direct
       transfer, reset in mid-operation and idle gating, against the
       specification.
     - check
     - Not a fault. Each release condition of interface section 5.5 is an
       event or request term of the list. A hand-over changes only the CAM's
       active bit, and the waiter's requests rise from that register in the
       next cycle. The wake register equals the former wake in every cycle,
       a tick parked at its last value included, because both load on the
       tracker's shared clock. The pending snoop targets read entry
       registers only. The gates are open while reset is low. Every new
       term needs ``valid`` or is a one-cycle event, so an idle tracker has
       every entry and victim enable low.
     - On the RTL with ``a_cg_gnt_open`` and the per-grant assertions: the
       tracker unit testbench (59 cases, seeds 1 and 2, both builds), and
       ``test_latency``, ``test_flows``, ``test_all_flows``, ``test_dct``,
       ``test_retry``, ``test_atomics``, ``test_exclusive``,
       ``test_power_disconnect`` and ``test_reduced`` (61 cases). Every
       case passed with no assertion, the idle check included.

9 Findings on the idle-power plan
=================================

The plan to gate the last registers on the free-running clock was reviewed
before its RTL, from the requirements and the microarchitecture, for faults
in ordinary operation, at mode changes and against the timing budget. The
plan placed each RAM macro on a gate of its own opened by its access, the
register block's registers on a gate opened by the APB select or their
events, and the memory requester's input registers on a gate opened by the
arriving valid. Each finding below was taken into the plan. IDs begin with
I. The top-level tests named were written from the specification before
the change, and pass on the RTL before it and on the RTL of this release.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - I1
     - The memory requester's input registers are gated by the arriving
       valid alone. A single read loads the read register and is taken in
       the next cycle. Nothing new arrives, the gate stays shut, and the
       same ReadNoSnp is sent in every cycle. A decision that overtakes its
       read is lost and the flow hangs.
     - high
     - A gate's enable covers every cycle in which a register behind it can
       change: the arriving valid, the register's own valid and the
       overtaking decision. Otherwise the valid bits, the write ready and
       the drain room stay on the free-running clock and only the payloads
       are gated.
     - ``test_idle_power.SingleReadThenIdle`` (an RN-I ReadNoSnp and an
       RN-F ReadShared miss, each followed by 1,500 idle cycles, with one
       ReadNoSnp at the SN-F and one completion each, and a ReadShared
       served by a dirty owner with at most one ReadNoSnp), ``test_latency``,
       the memory requester unit testbench's decision-before-read case and
       the hold assertion of its input gate.
   * - I2
     - The register block's event samples and error inputs are gated by
       their own event. A sampled 1 never clears, so ``CNT_REQ`` counts in
       every cycle, the register enable stays high and misses the
       idle-gating target, and a corrected-error interrupt sets again
       after every clear.
     - high
     - As for I1, the enable is the event or a sample that is not zero.
       Otherwise the one-bit valids stay on the free-running clock with
       their reason and only the wide payloads are gated. The enable meets
       the setup margin of the clock gate.
     - ``test_idle_power.CounterAfterOneRequest`` (``CNT_REQ``,
       ``CNT_SNP`` and ``CNT_RETRY`` exact and the other event counts equal
       to the testbench's after one ReadNoSnp and after one snooped
       ReadShared, and unchanged after 1,500 idle cycles) and
       ``CorrectedErrorThenIdle`` (log, count and ``IRQ_STATUS`` after one
       corrected SF error and an idle, and ``SF_CORR`` and ``o_irq`` still
       clear 1,500 cycles after the clear), both with the idle check after
       each step, and ``test_single_events`` of ``make test-regs``.
   * - I3
     - ``o_irq`` is registered behind a gate opened by the APB select or
       the event. It changes one cycle after them, when the gate has
       closed, so an interrupt is not raised or not cleared until an
       unrelated access.
     - high
     - ``o_irq`` is registered from the next-state status and enable, or
       stays on the free-running clock.
     - ``test_idle_power.InterruptWithApbIdle``: ``PROTOCOL`` raised twice,
       masked, unmasked and cleared, and ``SN_RESP_ERR`` raised by an SN-F
       read DERR and cleared, each step followed by 400 cycles without an
       APB access. ``o_irq`` must follow within 4 cycles of a logged event
       or of the SN-F response, and 2 cycles of the write's access phase
       (interface section 10.5), and then hold. ``CorrectedErrorThenIdle`` does the same
       for ``SF_CORR``. ``test_irq_idle`` of ``make test-regs``.
   * - I4
     - ``CNT_CYCLES`` and ``CNT_CG_PIPE`` are clocked only while counting
       is enabled. A clear written while counting is stopped is lost, and
       the event sums of the last three cycles before a stop are dropped.
     - medium
     - Their enable includes the counting enable, an event sum not yet
       added and the clearing write.
     - ``test_idle_power.StoppedCountersClear`` (stop, read, clear while
       stopped and read, each after a long idle, then counting again from
       zero) and ``StopWhileEventsArrive`` (three stops under traffic, with
       ``CNT_CYCLES``, ``CNT_SF_CE``, ``CNT_SNP``, ``CNT_RETRY`` and the
       three enable counters equal to the testbench's counts up to the
       stop's access phase, and ``CNT_REQ`` no more than the requests sent
       by then), and ``test_counter_stop`` of ``make test-regs``.
   * - I5
     - The flop-array model of the RAM wrapper sits behind a gate that is
       shut in the off state, so it never fills the array with X, and a
       grow that wrongly skips the clear sweep passes every test.
     - medium
     - The simulation-only power-state model stays on the free-running
       clock. Only the array's write and read registers are gated.
     - ``test_idle_power.GrowAfterMacrosOff``: four full sets, a shrink to
       4 ways with the macros off, an idle, a grow to 16 ways, then lines
       allocated and looked up in ways 4 to 15 and fresh sets read. A grow
       without the clear sweep leaves the regrown ways unknown, and the
       test then fails on X, on an SF error event, on a snoop that the
       reference model does not expect or on ``SF_STATUS.OCCUPANCY``.
       With the clear sweep skipped in a copy of the RTL, this test and
       ``test_power_ways.RetentionVersusOff`` both failed on X. That
       copy is not kept as a mutant row.

10 Findings on the port-level fixes
===================================

The fixes of this release were reviewed before their RTL, from the
requirements and the interface specification, by working cases through
them. The plan gave a forward slot a mark once its Fwded response is in,
kept clean snoop data out of memory writes, let ``o_qactive`` follow the
wake inputs without a clock edge, cleared a node's monitors once at its
disconnect, gave each requester a share of the line buffers, dropped the
tracker's lifetime bound, counted waiting victims in ``VB_USED``, brought
the macro power states to ports with a wake time, and constrained and
placed the Q-Channel synchronizer. Each finding below was taken into the
design. IDs begin with P. The reviewer found the forward mark, the
``VB_USED`` count and the synchronizer constraints sound.

.. list-table::
   :header-rows: 1
   :widths: 7 30 7 28 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - A connected RN-F holds ``i_rnf_syscoreq`` high, so ``o_qactive``
       stays high while the node is quiesced and its clock stopped. A
       second RN-F that raises SYSCOREQ makes no edge at the port and waits
       for SYSCOACK for ever, and a node with a connected RN-F is never
       quiesced while idle.
     - high
     - SYSCOREQ counts towards ``o_qactive`` only while its connect or
       disconnect handshake is pending (SYSCOREQ differs from SYSCOACK),
       in the registered term and in the wake term (section 9.4).
     - ``test_power_qchannel.AcceptWhenIdle`` (low while quiesced with
       every RN-F connected), ``WakeBySyscoreqWithClockStopped`` and
       ``WakeBySyscoreqFallWithClockStopped``, and the power-manager unit
       testbench.
   * - P2
     - Under a per-requester share, an atomic that becomes active on its
       line needs three buffers while six writes of the same requester
       queued behind it hold one each, so the atomic never fits and the
       writes never become active.
     - high
     - Only the request active on a line asks for line buffers, so the
       requests queued behind it hold none and the active one always fits
       once its requester's earlier lines finish.
     - ``tb_pocq`` case ``share_same_line`` and
       ``test_slow_consumer.ShareWithSameLineWrites``. The point is covered
       by ``tb_pocq`` case ``same_line_waiters`` and
       ``test_slow_consumer.HeldLineAtomicAndWrites``.
   * - P3
     - A registered "at share" flag lags a grant, so a port at seven of
       eight is granted an atomic's three buffers and then one more before
       the flag follows, and three withholding requesters take every
       general buffer.
     - medium
     - The tracker keeps a registered room bit per context, formed from
       its port's count as it stands at the start of the next cycle, and a
       port that asks loses its room for the next cycle, so its grant is
       counted before it can be granted again (microarchitecture section
       8). Assertions check that every counted request fits its share and
       that no count passes ``DBUF_RN_MAX``.
     - ``a_share_room`` and ``a_share_bound`` in every test, ``tb_mem`` case
       ``requester_share``, ``test_slow_consumer`` with one and three
       withholding requesters. The point is covered by ``a_send_room``,
       ``a_send_spaced``, ``a_take_on_room`` and ``a_push_owed`` in every
       test, ``tb_mem`` cases ``credit_take`` and ``credit_back``, and
       ``test_slow_consumer.WithheldLineBuffersFourRequesters``.
   * - P4
     - A read chooses direct cache transfer while its requester's share
       has one buffer left, another flow of that requester takes it, and
       the owner declines with dirty data that then has no buffer, so its
       beats would block the owner's DAT channel.
     - medium
     - The direct path binds the read's buffer before the forwarding snoop
       is sent and only while the requester's share has room for it
       (section 6.8).
     - ``tb_pocq`` case ``requester_share`` and
       ``test_slow_consumer.DeclinedForwardAtFullShare``. On the mended
       design the forward was not chosen at a full share, so the decline
       itself was reached only on the RTL before the change. The point is
       covered by ``tb_pocq`` case ``credit_room_gating`` and
       ``test_slow_consumer.DeclinedForwardWithHeldCredits``.
   * - P5
     - A 4-byte WriteUniquePtl shares a 64-bit chunk with clean snoop data
       that carries poison or DERR, and the chunk's poison reaches memory
       although none of its clean bytes is written.
     - medium
     - A chunk that holds requester or passed-dirty bytes keeps only their
       poison, and a chunk with no byte written carries no poison to the
       SN-F (section 6.1).
     - ``tb_mem`` cases ``clean_snoop_ptl_*`` in both arrival orders, and
       ``test_snoop_errors.CleanSnoopDataDiscarded``.
   * - P6
     - A reset taken while macros are off powers them up at its first
       edge, and the initialization sweep then writes a macro whose supply
       has not settled.
     - medium
     - A reset taken while a macro may be parked, power-up included, is
       held for ``SF_MACRO_WAKE`` (64) edges (sections 4.4 and 9.2).
     - ``test_power_ways.MacroPowerPorts`` and the power-manager unit
       testbench. Nothing in the design checks the reset's length.
   * - P7
     - With a term that follows the inputs, ``o_qactive`` is high in reset
       while SYSCOREQ or a link request stays high, against the reset
       table of section 4.4.
     - low
     - The input term acts only while the node is stopping or quiesced,
       which never holds in reset.
     - Power-manager unit testbench.
   * - P8
     - The new path from the wake inputs to ``o_qactive`` could be left
       untimed or miss the period between the port delays.
     - low
     - It is timed with the port delays, and the layout report fails the
       power-manager block when it is not timed.
     - ``make pnr``, block pwr.
   * - P9
     - An exclusive read that becomes active near its node's disconnect
       keeps its monitor or not depending on when a clear "within three
       cycles" lands.
     - low
     - The clear point is stated exactly and comes ahead of any monitor
       update decided in its cycle. Section 6.11 gives the window in which
       either outcome is correct.
     - ``tb_excl`` case ``clear_point_of_disconnect``, ``tb_pocq`` cases
       ``excl_read_connected_falls_*``, ``test_exclusive`` probes.
   * - P10
     - A per-entry progress property that waits for "nothing outside the
       home node awaited" still fires for the twelfth of twelve writes to
       one line behind 500-cycle Comps.
     - low
     - The lifetime bound is removed and not replaced. The testbench's
       cycle watchdog is the only progress check left.
     - ``test_lifetimes`` and the ``tb_pocq`` slow-queue cases.
   * - P11
     - NewData of a near atomic whose InitialData is clean snoop data could
       take the clean bytes' write mask and leave bytes of its full write
       unset.
     - low
     - NewData is written whole at requester level.
     - ``tb_mem`` case ``clean_snoop_as_data``.
