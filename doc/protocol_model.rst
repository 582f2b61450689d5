==========================================
Kashan-HNF Protocol and Pipeline Models
==========================================

1 Overview
==========

The coherence protocol of the home node is checked in two Murphi models with
the rumur model checker. The message model (``model/kh_protocol.m``) follows
every flit between two RN-F and the home node for one line. The pipeline model
(``model/kh_pipeline.m``) follows one snoop-filter bank, the tracker's hazard
CAM and the victim buffer cycle by cycle. Both are run by ``make model``, which
calls ``model/run_models.sh``. The script translates each model, compiles the
verifier with ``gcc -O2 -mcx16 -lpthread``, runs it under a 300 s time-out on
two threads and fails on any error, time-out or missing tool. The output goes to
``build/model``.

The script also runs copies of the models with one protective rule switched off
(section 7), on one thread so that the search stays breadth-first and reports
the shortest trace. Each of these runs must report its counterexample, so a
model that can no longer find a known fault fails ``make model``.

Idle fields are undefined in both models (message slots, free tracker entries,
free victim entries, empty pipeline stages), so a state holds only live data.

2 Message Model
===============

2.1 Structure
-------------

The model has two RN-F, two tracker entries, one line and a data value domain of
three. Every channel is a slot per message class and node, so messages of
different classes can overtake each other in any order. Sending into a full slot
is an error (a lost message), and every receiving rule raises an error on a
message that its state does not expect (a duplicated or stray message).

The modelled state is listed in the following table.

============================  ==================================================
State                         Contents
============================  ==================================================
RN-F                          Cache state (I, SC, UC, UD), value, one
                              outstanding request and its retry phase, a held
                              protocol credit, SYSCOREQ
Home to RN-F slots            RetryAck, PCrdGrant, completion (Comp,
                              CompDBIDResp, CompData), snoop
RN-F to home slots            Request (with AllowRetry), snoop response,
                              CompAck, CopyBack data
Tracker entry                 State, requester, opcode, class, owed snoop
                              responses, forward success, early CompAck, granted
                              state. An atomic adds near or far, its
                              speculative read and that read's value, its
                              InitialData and its SN-F write in flight.
Snoop filter                  Presence bit per RN-F, unique or shared
Admission                     Owed credit per port, low-class turn counter
Power                         SYSCOACK, disconnect state, sweep done per RN-F
Memory                        Line value, and the last value of the serial order.
                              An atomic's SN-F write completes in a rule of its
                              own.
============================  ==================================================

2.2 Flows
---------

The flows follow the flow table of the architecture. The snoop-filter entry is
written by the lookup from the request and the lookup alone, before any snoop
response. The flows and the messages they exchange are listed in the following
table.

==================  ===============  ====================================  ==========================
Request             Lookup           Home node action                      Requester ends in
==================  ===============  ====================================  ==========================
ReadShared          miss             CompData from memory                  UC
ReadShared          S, other         CompData from memory                  SC
ReadShared          U, other         SnpNotSharedDirtyFwd, DCT or          SC
                                     CompData from memory after the
                                     dirty data is written
ReadUnique          miss             CompData from memory                  UC
ReadUnique          S, other         SnpCleanInvalid to others, then       UC
                                     CompData from memory
ReadUnique          U, other         SnpUniqueFwd, DCT or CompData from    UC or UD
                                     memory
CleanUnique         any              SnpCleanInvalid to others, Comp       UC, or I if its copy was
                                                                           snooped away
WriteBackFull       any              Own bit cleared, CompDBIDResp,        I
                                     data written if its state is UD
Evict               any              Own bit cleared, Comp                 I
Atomic (near)       any              SnpUnique to every holder including   I
                                     the requester. InitialData from
                                     passed-dirty snoop data, else from
                                     the speculative or a later memory
                                     read. CompData I, then NewData
                                     written to the SN-F, release on its
                                     Comp
Atomic (far)        any              SnpUnique to every holder including   I
                                     the requester. Passed-dirty data
                                     written to the SN-F, and after its
                                     Comp the atomic executed there,
                                     CompData I from the SN-F
==================  ===============  ====================================  ==========================

The atomic of the model is an AtomicLoad that adds one. A near atomic may
issue its speculative read before its lookup, which stands for its three
buffers being granted in time, and the SN-F samples the line when it returns
the data. Snoop data with ``pass_dirty`` becomes the InitialData and the
speculative data is dropped whether it has arrived or not. Memory data becomes
the InitialData only once every snoop has answered without data. Near and far
execution are checked in two runs, selected by the constant ``FAR_ATOMICS``.

A read or CleanUnique keeps its line locked until its CompAck arrives. An RN-F
may store to a UC or UD line at any time it has no request outstanding, and may
drop a clean line silently.

2.3 Retry and Protocol Credits
------------------------------

RN-F 0 is in the low class and RN-F 1 in the high class. One of the two entries
is reserved for the high class, so the low class holds at most one entry, and
every second freed entry goes to an owed low-class port before an owed
high-class port. Traffic to other lines, of either class, can take and free
entries at any time, which is how the tracker fills at this size.

A request that finds no entry for its class gets RetryAck, and its port is owed
a credit. A freed entry is reserved for the chosen owed port and PCrdGrant is
sent. RetryAck and PCrdGrant may reach the RN-F in either order. The RN-F
resends with AllowRetry clear once it holds both, and that request takes the
reserved entry. A request with AllowRetry clear and no reserved entry is an
error.

2.4 Coherency Disconnect and Reset
----------------------------------

An RN-F lowers SYSCOREQ only with its cache invalid and no request outstanding.
The home node then stops targeting it and masks its presence bit. SYSCOACK falls
only after every snoop already sent to the node has been answered. A snoop that
reaches a node after SYSCOACK has fallen is an error, because the node may be
powered down. The sweep then clears the presence bit, and a new SYSCOREQ is
acknowledged only after that sweep.

A reset of the home node clears the tracker, the channels, the snoop filter and
SYSCOACK. A connected RN-F sees SYSCOACK fall, invalidates its cache, abandons
its transactions and lowers SYSCOREQ before reconnecting. Dirty data is lost by
design, so the serial order restarts from the memory value.

2.5 Properties
--------------

The invariants checked in every state are listed in the following table.

=================================  =============================================
Property                           Rule
=================================  =============================================
At most one unique copy            An RN-F in UC or UD implies every other RN-F
                                   is in I
Presence covers every copy         A valid copy has its presence bit, or a snoop
                                   owed to it by the active flow, or its own
                                   CopyBack in progress
Unique copy recorded unique        With no flow active on the line, a UC or UD
                                   copy implies the entry is unique
Every copy holds the last value    A valid copy holds the last value of the
                                   serial order
Memory current                     With no dirty copy and no dirty data in
                                   flight, memory holds the last value
Disconnected node holds nothing    SYSCOREQ low implies I and no request
Snoop in flight exactly once       Each owed snoop response has exactly one of
                                   its snoop or its response in flight
Completion in flight exactly once  An entry waiting for CompAck or CopyBack data
                                   has exactly one of its completion or the reply
                                   in flight
Credit bookkeeping                 A granted credit is no longer owed, and a
                                   reserved entry belongs to a port with a
                                   request outstanding
=================================  =============================================

Every read checks that its data is the last value of the serial order, and every
atomic checks the value it reads before it writes the next one. The liveness
property requires that from every reachable state a state can be reached in
which no request is outstanding and no tracker entry is active on the line.
Rumur checks this as reachability from every state, which finds deadlocks and
livelocks but not starvation under an unfair schedule. Deadlock detection is
also on.

3 Pipeline Model
================

3.1 Structure
-------------

The model has one bank with one set of two ways, three lines that map to that
set, two RN-F, two tracker entries and one victim-buffer entry. Lines and RN-F
are scalarsets, so states that differ only by their names are merged. The rules
``cycle with request`` and ``idle cycle`` are one clock edge each. Flow
completions and back-invalidation completions are separate events that take
effect at the start of the next cycle, so any number of them can fall between
two edges.

The cycle performs these steps in order:

1. L3 writes the row decided in the previous cycle, and its lookup goes on to its
   flow.
2. L2 compares the row read in L1, with the row written in this cycle forwarded
   in its place, decides the new entry, evicts into the victim buffer if needed,
   and passes the new row to L3.
3. L1 reads the row for the head of the bank queue, unless L3 writes in this
   cycle.
4. A new request is allocated and searches the hazard CAM, which already holds a
   victim evicted in step 2 of the same cycle.

The tables of the model are listed in the following table.

===================  ===========================================================
Table                Contents
===================  ===========================================================
Snoop-filter row     Per way: valid, tag, presence per RN-F, unique, and an
                     uncorrectable flag, plus the pseudo-LRU pointer and the
                     damaged-set flag
Tracker entry        State (waiting, queued, in the pipeline, replayed, in its
                     flow), requester, opcode, snoop targets, granted state
Victim entry         Line, presence, unique, waiting or back-invalidating
Hazard CAM           Per tracker entry and victim: line, owner flag, next
                     pointer of the wait list
Bank queue           Owners waiting for L1, in order
Pipeline registers   L2 lookup with its row, L3 row to write with or without a
                     lookup
RN-F caches          I, S or U per RN-F and line
===================  ===========================================================

3.2 Hazard CAM and Victim Buffer
--------------------------------

A request whose line has no owner becomes the owner and enters the bank queue.
Any other request is appended at the tail of its line's wait list. At release
the head of the wait list becomes owner in the same step, as a queued lookup or
as a back-invalidation.

An eviction places the victim in the CAM in the cycle it is decided. With no
owner on its line the victim becomes owner and starts its back-invalidation. If
a tracker entry owns the line, the victim is placed directly behind it, ahead of
its waiters. The owner that the victim sits behind takes the victim back at its
own L2 stage, and the victim's presence and state become its hit. When that
lookup must evict to place its own line, its victim goes into the entry just
freed in the same cycle. Any other lookup that must evict while the victim
buffer is full returns to its tracker entry and is queued again when a
victim-buffer entry frees.

3.3 Uncorrectable Entries
-------------------------

At most one uncorrectable error is injected per run, into the stored bits of a
valid way. The lookup that reads it drops the entry, records the set as
damaged, sends the row without the entry down the pipeline to be written, and
is queued again. Every later miss in a damaged set snoops every other RN-F with
an invalidating snoop and writes the new entry as unique to the requester.

3.4 Way Shutdown
----------------

With ``WAY_SHUTDOWN`` set, the top way of the set can be shut down once the
model is in any state. Allocation into the way stops at once, and a sweep of
it is asked for. Lookups sample the allocation mask in L1, as the RTL does,
so a lookup already past L1 may still allocate in the leaving way. A sweep
step enters L1 when the queue is empty, or ahead of the queue head on the
cycles the rule chooses, and never while its previous step is in L2. In L2 it
moves a valid entry of the way to a free victim entry and writes the row
without it, or repeats when the victim buffer is full, and marks the way
retired once it finds the way empty. From then on L1 reads the row with the
way masked. No request is made while the way is retired, and once every
lookup has finished the way returns empty and may be shut down again. This
run is made without the injected error, and it adds two checks:

* the retired way holds nothing, in the macro or in the row pending in L3,
* the liveness property also requires that the sweep finishes.

3.5 Properties
--------------

The invariants checked in every state are listed in the following table.

==========================  ====================================================
Property                    Rule
==========================  ====================================================
One owner per line          At most one owner per line, and exactly one when any
                            agent holds the line
Wait list is one chain      Every non-owner has exactly one predecessor on its
                            own line, and the owner has none
Work belongs to the owner   Queued, replayed, pipelined and flowing entries are
                            owners, waiting victims sit directly behind a
                            tracker owner
At most one unique copy     A U copy implies every other RN-F is in I
Presence covers every copy  A valid copy has its presence bit in the filter
                            (the row pending in L3 counts as written), in a
                            victim, or in the snoop targets of its line's active
                            flow, or its line has no entry in a damaged set
==========================  ====================================================

The liveness property requires that every state can reach one with every
tracker entry and victim entry free. Deadlock detection is also on.

4 Results
=========

Both models were run by ``make model`` (that is, ``bash model/run_models.sh``)
on an 8-core 2.0 GHz Xeon host shared with other jobs, with two checker threads
each. The time is the wall-clock time of the verifier alone, as the script
reports it. The results are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 14 34 12 12 8 10

   * - Model
     - Size
     - States
     - Rules fired
     - Time
     - Result
   * - kh_protocol, near atomics
     - 2 RN-F, 2 tracker entries, 1 line, 3 values
     - 3,215,544
     - 15,519,600
     - 139 s
     - no error
   * - kh_protocol, far atomics
     - 2 RN-F, 2 tracker entries, 1 line, 3 values
     - 2,885,760
     - 13,944,852
     - 129 s
     - no error
   * - kh_pipeline
     - 2 RN-F, 2 tracker entries, 1 victim entry, 2 ways, 3 lines
     - 2,330,754
     - 7,018,446
     - 167 s
     - no error
   * - pipeline_way_shutdown
     - As kh_pipeline, top way shut down, no injected error
     - 1,076,344
     - 4,575,374
     - 221 s
     - no error

Most of each run is spent proving the liveness property after the state space
has been explored. Runs of the same models on the same host took between 85 s
and 110 s for the message model and between 150 s and 175 s for the pipeline
model, depending on the load. The message model runs with atomics took the
times above at a load average of about 25 on eight cores, and the near run
took 263 s at another time of heavy load, within 40 s of the time-out. The
runs with a rule switched off (section 7) each stop at their counterexample within a few seconds.
The way-shutdown run of the pipeline model was made on its own, with the
script's translation, compiler options and two threads.

5 Coverage Limits
=================

The models leave out the items listed in the following table. Each item is
covered by simulation instead, or is outside the protocol the models check.

=================================  =============================================
Left out                           Reason or replacement
=================================  =============================================
ReadOnce, ReadClean,               Same lookup outcomes as the modelled reads
ReadNotSharedDirty, MakeUnique,    and upgrades, at a larger state space
WriteCleanFull
WriteUnique, WriteNoSnp,           Non-caching requesters and merging are data
maintenance operations             path work, covered by the directed tests
Atomic results other than one      The value check needs only an ordered update
increment, AtomicStore's Comp,     of the line. Results and completions are
merged CompDBIDResp                covered by the unit and top-level tests
TxnData timing                     TxnData is taken to arrive when the flow
                                   needs it. It changes no line state, and its
                                   own rule doubled the state space
Beats of memory data               A speculative read returns in one step. The
                                   snoop data is taken in the same way whether
                                   none, one or both beats have arrived, and the
                                   top-level race test covers the beat order
Memory (SN-F) ports                Outside atomics a memory write completes at
                                   once, so the wait for the SN-F Comp before
                                   release is not modelled for those flows
Speculative reads of plain reads   The decision is local to the memory
and dropped read data              requester and adds no state to the line
                                   protocol. An atomic's speculative read is
                                   modelled
Link credits and link states       Channels are slots, and reset is a single
                                   step in which every RN-F sees SYSCOACK fall
Starvation                         Rumur liveness is reachability, so the every
                                   Nth low-class grant is modelled but its
                                   fairness is not proved
Second request from one RN-F       In the message model each RN-F has one
                                   request outstanding
Victim buffer and back-            The message model has one line; the pipeline
invalidation in the message model  model covers them
Correctable errors, disconnect     Not in the pipeline model; its error model is
and clear sweeps, more than one    one uncorrectable error per run. The way
uncorrectable error, errors        shutdown run has no injected error, and no
during way shutdown, requests      request is made while the way is retired.
while a way is retired             The SF unit testbench sweeps with lookups
                                   stopped.
Two admission lanes                One request is allocated per cycle
Data values in the pipeline model  Caches hold states only; the message model
                                   checks values
=================================  =============================================

6 Decisions for the Specification
=================================

Writing the models required the decisions listed in the following table. The
specification must state each of them.

====  ==========================================================================
No.   Rule
====  ==========================================================================
D1    The snoop-filter entry is written by the lookup from the request and the
      lookup result alone. A ReadShared that hits a unique entry of another
      RN-F writes the entry shared with both nodes, grants SC whether or not the
      owner forwards, and leaves a presence bit that may outlive the owner's
      copy.
D2    A ReadShared that finds the entry shared but only with its own stale bit
      is treated as a miss and granted UC.
D3    The CompAck of a forwarded read can arrive before the owner's snoop
      response. The tracker entry records it and releases when the response
      arrives.
D4    Dirty data returned to a CleanUnique's snoop is written to memory before
      Comp. A ReadUnique whose SnpUniqueFwd is not forwarded writes the
      returned dirty data to memory and sends CompData UC. A forwarded
      ReadUnique passes the dirty line to the requester as UD.
D5    An RN-F that receives a forwarding snoop while its own CopyBack of the
      line is outstanding, or while it holds no unique copy, does not forward.
      It answers with SnpResp_I or SnpRespData_I_PD and ends in I, and the flow
      sends CompData from memory after the dirty data is written.
D6    PCrdGrant may arrive before RetryAck. The RN-F holds the credit and
      resends with AllowRetry clear when both have arrived.
D7    A freed entry is reserved at once for an owed port of an eligible class.
      The low class is eligible while it holds fewer than the entries minus
      the reserve (entries held by the low class include reserved entries and
      entries of any line), and takes every Nth freed entry when it is owed.
D8    While a node disconnects, a lookup writes presence only for connected
      nodes and leaves the bits of the disconnecting node for the sweep.
D9    A snoop must never reach a node after its SYSCOACK has fallen. SYSCOACK
      falls only after every snoop already sent to the node has been answered.
D10   An atomic executed at the home node keeps its requester in the target
      vector. The requester answers the SnpUnique while its atomic is
      outstanding and makes no store to the line until Comp.
D11   A lookup that takes back its victim and must evict to place its own line
      puts its victim into the same victim-buffer entry in the same cycle.
D12   Every lookup queued again for lack of a victim-buffer entry is re-queued
      when any entry frees, including an entry freed by a take-back that
      needed no eviction.
D13   The lookup that reads an uncorrectable entry drops it, records the set as
      damaged, writes the row without the entry, and is queued again. The
      replayed lookup, like every later miss in the set, sends an invalidating
      snoop to every connected RN-F other than the requester, uses no DCT, and
      writes the new entry unique to the requester (a ReadShared is granted
      UC).
D14   The row written in L3 is forwarded to the lookup in L2 in the same cycle.
      A write in L3 blocks the L1 read of that cycle, so no other forwarding
      path is needed.
====  ==========================================================================

7 Counterexamples and Directed Tests
====================================

Each counterexample below was found by the model with one protective rule
switched off, and ``make model`` repeats each of these runs. Each becomes a
directed test at the top level. Lines A, B and C map to one snoop-filter set.
The counterexamples are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 5 25 35 35

   * - No.
     - Run and violation
     - Stimulus at the ports
     - Correct outcome
   * - C1
     - Message model, line released before its CompAck. Violation: unique copy recorded unique (RN-F0 ends UC while RN-F1 is granted SC).
     - RN-F0 ReadShared A (uncached). RN-F1 ReadShared A one cycle later. RN-F0 withholds its DAT credit so that its CompData waits at the home node.
     - No snoop reaches RN-F0 before its CompAck. RN-F1 then gets forwarded data. RN-F0 and RN-F1 end in SC, and the entry is shared by both.
   * - C2
     - Message model, SYSCOACK lowered before the snoops are drained. Violation: snoop reached a disconnected node.
     - RN-F0 ReadShared A (uncached) and RN-F1 ReadShared A one cycle later. RN-F0 takes its CompData, drops A silently, sends CompAck and lowers SYSCOREQ while RN-F1's lookup sends it SnpNotSharedDirtyFwd. RN-F0 delays that snoop on its SNP input.
     - SYSCOACK of RN-F0 falls only after RN-F0 has answered the snoop (SnpResp_I, no forward). No snoop reaches RN-F0 after SYSCOACK falls. RN-F1 gets CompData from memory and ends in SC. RN-F0's presence bit is cleared before it may reconnect.
   * - C3
     - Pipeline model, take-back without reuse of its victim entry. Violation: deadlock.
     - Victim buffer of one entry, four ways enabled. RN-F1 ReadShared A and three more lines of A's set, A being the pseudo-LRU way, and all complete. RN-F0 ReadShared C of the same set, and RN-F0 ReadShared A one cycle later. C evicts A into the victim buffer behind A's owner, whose lookup then needs a victim. RN-F1 Evict A.
     - Both reads complete. A's lookup takes back its victim and puts its own victim in the same victim-buffer entry, which is then back-invalidated. RN-F0 and RN-F1 hold A in SC. No request waits longer than the test's cycle watchdog.
   * - C4
     - Pipeline model, detecting lookup treated as a plain miss. Violation: presence covers every copy (RN-F0 granted UC while RN-F1 holds A).
     - RN-F1 ReadShared A (granted UC) and stores to it (UD). RN-F0 ReadShared A. Before RN-F0's lookup, a double-bit error is injected in A's snoop-filter entry in the RAM model.
     - The error is logged with its set and the interrupt is raised. RN-F1 receives SnpCleanInvalid and returns its dirty data, which reaches memory. RN-F0 receives that data without DCT and ends in UC. RN-F1 ends in I.
   * - C5
     - Pipeline model, no forwarding of the row written in L3. Violation: presence covers every copy (B overwrites A).
     - RN-F1 ReadShared A and ReadShared B on consecutive cycles into an empty set. RN-F0 ReadUnique A.
     - A and B occupy different ways. RN-F0's ReadUnique of A snoops RN-F1, which ends in I for A.
   * - C6
     - Message model, near atomic keeping its speculative data when snoop data arrives. Violation: memory current when no dirty data exists (the dirty data is lost).
     - RN-F0 ReadShared A (uncached, granted UC) and stores to it (UD). RN-F1 AtomicLoad A (near). The SN-F returns the speculative ReadNoSnp before RN-F0 answers the SnpUnique, and RN-F0 delays its SnpRespData.
     - RN-F0 ends in I. RN-F1's CompData I carries RN-F0's dirty data as the InitialData, and memory ends with NewData computed from it.
   * - C7
     - Message model, far atomic sent to the SN-F before the snoop data write's Comp. Violation: far atomic reads a stale value.
     - Atomic region covering A set to far. RN-F0 ReadShared A (granted UC) and stores to it (UD). RN-F1 AtomicLoad A. The SN-F delays its Comp of the WriteNoSnpFull of RN-F0's dirty data.
     - The atomic reaches the SN-F only after that Comp. RN-F1's CompData I carries the dirty data, and memory ends with the atomic applied to it.

The model found C3 at two ways with lines A, B and C. At the full size the
same deadlock needs every victim-buffer entry held by a victim that sits
behind an owner whose lookup must evict, and the top-level test
``test_model_cases.VictimBufferFullTakeBack`` builds exactly that with 16
victims and 16 take-backs. The model with the rule of D11 in place finds no
deadlock.
