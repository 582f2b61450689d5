.. ============================================================================
.. architecture.rst  Kashan-HNF microarchitecture
.. ============================================================================

============================
Kashan-HNF Microarchitecture
============================

1 Overview
==========

Kashan-HNF (``kh_hnf``) is a fully coherent home node and point of coherence
for eight RN-F ports, four RN-I ports and two SN-F ports. It runs on one
clock, ``i_clk``, with one synchronous active-low reset, ``i_rst_n``, and
targets 360 MHz (2.78 ns) at the ASAP7 slow corner. The APB port, the
Q-Channel and the coherency-connect handshakes are synchronous to ``i_clk``,
except ``i_qreqn``, which passes through ``kh_sync``, and ``o_qactive``,
which follows the wake inputs without a clock edge while the node is
stopping or quiesced. What is visible at the
ports and registers is specified in the interface specification, which also
holds the transaction flows.

Every size is a parameter of ``kh_pkg``. The full configuration is the
product, and the reduced one (``KH_CFG_REDUCED``) is the one laid out. The
two are compared in the table below.

=================================  ===========================  ===========================
Parameter                          Full                         Reduced
=================================  ===========================  ===========================
RN-F / RN-I / SN-F ports           8 / 4 / 2                    8 / 4 / 2
Tracker entries                    64                           16
Snoop filter entries               32,768 (2,048 sets x 16)     4,096 (256 sets x 16)
Snoop filter banks x macros        4 x 4                        4 x 4
Rows per macro                     512                          64
Victim buffer                      16                           16
Line buffers                       32                           32
Outstanding per SN-F port          32                           32
Physical address                   44 bits                      44 bits
=================================  ===========================  ===========================

A line is 64 bytes and moves as two 256-bit beats. Node IDs are fixed by
port: RN-F 0 to 7, RN-I 8 to 11, the home node 12, SN-F 13 and 14.

2 Units
=======

The block is built from eleven units and four wrappers. Each unit owns its
state, and units are connected by valid/ready handshakes or by events whose
payloads are packed structs of ``kh_pkg`` (section 9). The units are listed
below.

=============  ===========================================================================
Unit           Owns
=============  ===========================================================================
kh_link        Channels, credits, ingress FIFOs, egress merging, DCT routing, link states
kh_admit       Arbitration over 12 request ports, QoS classes, retry and protocol credits
kh_pocq        Tracker entries, hazard CAM, wait lists, flow engines, ordered streams, release
kh_sf          Four bank pipelines, SF macros, SECDED, pseudo-LRU, victim buffer, sweeps
kh_snp         Snoop groups, multicast issue, response counting, forward fields
kh_mem         Two SN-F requesters (kh_mem_port), 32 slots each, speculative reads,
               DMT return, read beats parked and drained by kh_mem_drain
kh_dbuf        32 line buffers with byte masks and poison, merging, beat order
kh_amo         Atomic ALU and near or far choice
kh_excl        Exclusive monitors of the 64 RN-F logical processors
kh_pwr         Connect and disconnect, way shutdown, macro power states, Q-Channel
kh_regs        APB registers, error syndrome log, event counters, interrupt
=============  ===========================================================================

kh_sf contains four bank pipelines (``kh_sf_bank``) and the victim buffer
(``kh_sf_vb``). Each bank places its own sweep sequencer (``kh_sf_sweep``),
its flop tree and damaged-set table (``kh_sf_set_state``), and its error
report and occupancy count (``kh_sf_report``).

The read commands, read issue, output queues and sent events of kh_dbuf are
placed in a module of their own (``kh_dbuf_rd``), which reads the buffer map, byte
levels and poison held in kh_dbuf.

The RAMs (``kh_ram_sp``, ``kh_ram_1r1w``), the clock gate (``kh_clkgate``)
and the synchronizer (``kh_sync``) are wrappers with their own simulation
models. A RAM wrapper maps an array of more than 4,096 bits to a PDK macro
and a smaller one to flops.

Every unit is built. The request path runs through kh_link, kh_admit,
kh_pocq, kh_sf, kh_snp, kh_mem and kh_dbuf, with direct cache transfer,
back-invalidation and SF error handling. Near and far atomics (kh_amo), the
exclusive monitors and RN-I ordered streams (kh_excl), coherency connect and
disconnect, way shutdown and the Q-Channel (kh_pwr), and the register block
(kh_regs) are attached to it.

3 Links and flits
=================

Flit layouts are the project's own and are declared once in ``kh_pkg``. Each
port has a receive and a transmit link with the states STOP, ACTIVATE, RUN
and DEACTIVATE. The home node grants one credit per ingress slot, and only
in RUN. A credit comes back three cycles after it was given when the
consumer takes the flit at once, so the REQ and DAT channels of an RN port
have three slots, which carry one flit a cycle. The SN-F DAT channels keep
four, because both SN-F ports stream read data at the full rate. The RSP
channels pass each flit on in the cycle after it arrives, hold no slot and
grant four credits. The home node holds up to 15 credits per transmit
channel. A transmitter in DEACTIVATE returns its credits as flits with
opcode 0, and the receiver lowers its acknowledge once all have come back
and RUN has ended.

The request buffer of each port holds two head slots ahead of a ring of
``DEPTH - 2`` entries (one for an RN REQ channel). Each flit is checked and
classified as it is written, and the ingress bits of section 6 are stored
beside it, so kh_admit ranks every head from flops. kh_admit sees the flit
of the older of the two slots, chosen by a register, and the ingress bits of
that slot from a register of their own (``head_tag_r``). Its ready clears
the older slot's valid bit, inverts the older-slot register and loads the
held ingress bits of the next slot. A slot that is free at the start of a
cycle is written in that cycle from the ring, or from the port when the ring
is empty, so the write enables of the flit registers depend only on
registered state and the arriving flit. The registers of one RN REQ buffer
(``DEPTH`` 3) are listed below.

==========================  ============  =====  ==============================================
Register                    Bits          Reset  Content
==========================  ============  =====  ==============================================
``slot_r[2]``               95 each       none   Flit (90 bits) and ingress bits of a head slot
``slot_valid_r[2]``         1 each        0      Slot holds a flit
``older_r``                 1             0      Older slot, selects the flit to kh_admit
``head_tag_r``              5             none   Ingress bits of the older slot
``ring_r[DEPTH-2]``         95 each       none   Entries behind the head slots
``rd_ptr_r``, ``wr_ptr_r``  log2 of ring  0      Ring pointers, absent with one ring entry
``ring_count_r``            1             0      Flits held in the ring
``count_r``                 2             0      Flits held in the slots and the ring
``crd_out_r``               2             0      Credits granted and not yet used
``offer_r``                 1             1      Credit offered in the next cycle
==========================  ============  =====  ==============================================

The held ingress bits start the admission decision at a flop, where a select
by the older-slot register would add a mux and its fan-out to the front of
the longest path of the core. Their next value is formed twice, once for a
pop (the other slot's bits, or those of the flit that fills it) and once
without (the bits held, or those of a flit that fills an empty pair), and
the ready picks one at the last gate. The head pair is updated as given in
the table below, and push, fill and pop may all happen in one cycle.

=========  ==================================  ===========================================
Action     Condition                           Effect
=========  ==================================  ===========================================
Pop        ``i_ready`` and a slot valid        Valid bit of the older slot cleared,
                                               older-slot register inverted, held
                                               ingress bits taken from the other slot or
                                               the flit that fills it
Fill       A slot free at the start of the     The free slot is written from the ring's
           cycle, and the ring holds a flit    read entry, or else from the port. With
           or a flit is pushed                 both slots free, slot ``older_r`` is written
                                               and its ingress bits are held
Ring push  A flit pushed while both slots are  The flit is written at ``wr_ptr_r``
           valid or the ring holds a flit
=========  ==================================  ===========================================

Two invariants hold and are asserted. When any slot is valid, the older slot
is valid, so ``o_valid`` is the OR of the two valid bits. When the ring holds
a flit, the older slot is valid, so a ring entry is never the oldest flit
and at most one slot is free. The older slot therefore always holds the
oldest flit. A flit that arrives while a slot is free, and the ring is
empty, is written into that slot in its arrival cycle and seen by kh_admit
in the next. With a fixed threshold the buffer presents the same flit in the
same cycle, and offers the same credits, as the head register and two-entry
ring that it replaces.

The credit offer is formed as in the data buffers. The count in the offer
leaves out the pop (``crd_out_nxt + count_r + push``), and the pop enters at
the last gate, where a claim equal to ``DEPTH`` still offers a credit when a
flit is popped. This is the same offer as before, so the credit loop stays
at three cycles and three credits carry one request a cycle. ``o_busy`` is
``count_r`` not zero, which keeps the channel clock running in the cycle that
fills a slot from the ring.

A data buffer is a ring of ``DEPTH`` entries with one-hot read and write
pointers, and each flit is written once. A flit that takes a credit is
written into the entry at the write pointer and stays there until the
consumer (kh_dbuf, kh_mem or a forward FIFO) takes it. The consumer sees the
entry at the read pointer through an AND-OR of the entries, and its ready
moves only the read pointer, the count and the credit offer, which is formed
as in the request buffer. A dropped flit or a credit return is written as
well, because the stray check decides late in the cycle, but it leaves the
write pointer in place, so its entry stays free. Each entry is on a clock
gate of its own that is open only in the cycle that writes it (section 10).
The registers of one RN DAT buffer (``DEPTH`` 3) are listed below.

==========================  ============  =====  ==============================================
Register                    Bits          Reset  Content
==========================  ============  =====  ==============================================
``g_entry[DEPTH].entry_r``  329 each      none   Flit, on the entry's own gated clock
``rd_sel_r``                ``DEPTH``     1      One-hot read pointer, selects the head
``wr_sel_r``                ``DEPTH``     1      One-hot write pointer, selects the entry written
``count_r``                 2             0      Flits held
``head_r``                  7             none   Chosen fields of the head entry
``crd_out_r``               2             0      Credits granted and not yet used
``offer_r``                 1             1      Credit offered in the next cycle
==========================  ============  =====  ==============================================

A data buffer can hold chosen fields of its head entry in ``head_r``
(parameter ``HEAD_MASK``, one bit per flit bit). These fields reach the
consumer from a flop, and the others through the one-hot read select. The
register is loaded on a pop, from the entry after the head or from the
arriving flit when the head was the only entry, and on a push into an empty
buffer, so it changes only where the pointers or the count change. The RN
buffers hold the opcode and ``tgt_id`` of their head (7 bits), which decide
whether a beat is a forward or goes to the line buffers. The SN-F buffers
hold the opcode, TxnID and DataID (12 bits), which kh_mem decodes into its
ready. The mask moves no beat and changes no cycle at the port, and a buffer
without a mask has no ``head_r`` after synthesis.

The buffer presents the same flit in the same cycle, and offers the same
credits, as the buffer it replaced, which moved every entry up a place a
cycle after each pop and so rewrote up to two flits for each flit taken.
Every buffer can pass a flit in every cycle, and ``make test-link`` measures
this for both depths (``tb_link_rx_dat``), together with the arrival order
and one entry clock edge for each flit taken.

Each outgoing RN DAT channel has four egress FIFOs, drained round-robin:
one of two beats for each SN-F port's read returns (DMT), one of two beats
for kh_dbuf, and one of ``FWD_DEPTH`` (4) beats for forwarded CompData.
kh_mem and kh_dbuf count the room in their own FIFOs and send a beat only
where it has room, so their beats never wait at the egress and a port that
is slow to return DAT credits holds back only its own data. A beat from
kh_mem that finds its FIFO empty is offered to the egress in the cycle it
arrives and is stored only when the egress does not take it. The beat comes
from kh_mem's output register, so the bypass begins at a flop.

A ``DAT_COMP_DATA`` beat received from an RN-F with an RN port as
``tgt_id`` is a forward. It leaves the owner's ingress FIFO for the forward
FIFO of its target, chosen round-robin among the owners in each cycle, and
is never seen by kh_dbuf. kh_pocq reserves the room for both beats before it
sends the forwarding snoop and is told by kh_link (``o_fwd_pop``) as each
beat leaves, so a forwarded beat never waits at the forward FIFO and the
owner's ingress never stalls behind a requester that holds its DAT
credits.

kh_link records every forwarding snoop that it transmits in a slot of its
requester (``kh_link_fwd``), with the owner, the requester's TxnID and the
snoop's TxnID. Each requester has ``FWD_DEPTH`` (4) slots, one per place of
its forward FIFO. A beat returns its place as it leaves, so a forward that
still waits for its last beat holds one place and a new forward can be sent
beside it. A CompData beat from an RN-F with an RN target is
checked on arrival and taken as a forward only when a slot of its target
holds the same owner and TxnID. The second matching beat frees the slot, and
so does a response from the owner without Fwded (``RSP_SNP_RESP`` or
``DAT_SNP_RESP_DATA``) that carries the snoop's TxnID, which declines the
forward. The owner's Fwded response with the snoop's TxnID marks the slot,
and a marked slot is freed by its second beat alone. The tracker can give
that TxnID to a new transaction as soon as the Fwded response is in, and the
new transaction's snoop responses from the same owner must not free the
slot. A beat that matches no slot is dropped before it enters the
ingress FIFO, its credit is granted again, and it is logged as
``EVT_ERR_STRAY_DAT``. It therefore never takes forward FIFO room reserved
for another forward.

3.1 Reserved DAT credits
------------------------

The DAT transmit channel of each RN port (``kh_link_tx_chan`` with
``RESERVE`` set) keeps the count of credits reserved for line-buffer data
beside its count of held credits. A take from kh_dbuf adds ``BEATS`` to the
reserved count, a back subtracts the beats it hands back, and each
line-buffer beat that leaves subtracts one from both counts. Line-buffer
beats may leave whenever a credit is held. Memory and forwarded beats may
leave only on spare credits, which are the held credits less the reserved
ones and less a take that may still come. The channel tells the data merge
from a register (``o_unreserved_ok``) whether such a beat may leave in the
next cycle, and the merge leaves the DMT and forward FIFOs out of its
round-robin while the flag is low. The line-buffer FIFO always takes part,
so the arbiter keeps its order among the FIFOs whose data may leave.

The room flag (``o_buf_crd_room``) is a register of the same channel. Its
contract with kh_pocq and kh_dbuf is given in the table below, where a take
is ``i_buf_crd_take`` high in cycle ``t``.

=================================  =====================================================
Rule                               Requirement
=================================  =====================================================
Flag                               The take follows the flag high in cycle ``t - 1`` or
                                   ``t - 2``
Spacing                            No other take of the same port in cycles ``t - 2`` to
                                   ``t + 2``, so takes of one port are at least three
                                   cycles apart
Back and line-buffer beats         Counted at the edge that ends their cycle, in any
                                   number, and never more than the port's reservations
=================================  =====================================================

Because a take may follow the flag by two cycles, the channel counts a take
as promised while the flag was high in either of the last two cycles, unless
a take has arrived in the meantime. The spacing leaves at most one such take
open. The committed credits are the reserved count, the take of the cycle
and the promised take, ``BEATS`` each. The flag is raised for the next cycle
only if ``BEATS`` credits are spare after an unreserved beat of this cycle,
or if a promised take already covers it, and the unreserved flag only if one
more credit is spare. The committed credits therefore never exceed the held
credits while the link runs, and a take never reserves a credit that a
memory beat has spent.

The tracker's buffer arbiter reads the flag through a register per context
and offers the allocation in the next cycle, and kh_dbuf registers the
take, so a take follows its flag by two cycles. The direct lookup decision
reads the flag in its decision cycle and allocates one cycle later, which
gives the same distance. A port offered a send allocation is offered none
in the next two cycles (section 5.2), which keeps the takes of one port at
least three cycles apart. With few credits the flag is high only in its
turns, so it may fall for some cycles while a flow waits for it.

With many credits spare, the room flag and the unreserved flag are both high
and stay high. With few credits, raising the room flag holds back memory
data, and the link cannot see whether the tracker wants a take. The two
then take turns. After ``BEATS`` unreserved beats have left while the room
flag was low, the flag has its turn. Memory data waits until ``BEATS``
credits are spare, the flag is held high for two cycles, and the turn ends
then or at a take. A turn that brought no take doubles the number of
unreserved beats before the next turn, up to ``8 * BEATS``, and a take
resets it. On a port with two credits that streams memory data, 20 takes
were made in about 260 cycles beside some 50 memory beats. With no take
asked, the port sent 109 memory beats in 200 cycles, where 133 leave with no
room flag at all. With two or more credits spare and no traffic, every flag
settles and the port's transmit clock gate closes.

A deactivation returns every held credit, reserved ones included, and keeps
the reserved count. After reactivation the reserved count may exceed the
held credits. Line-buffer beats then leave on the first credits that come
back, memory data waits until the held credits exceed the committed ones,
and the room flag stays low until ``BEATS`` more are spare. A port that
grants fewer than two credits never raises the room flag.

Every register of the reservation is on the port's transmit clock gate. Its
enable takes the channel's busy output, which is high in a cycle with a take,
a back or a take in the previous cycle, while the room flag differs from its
copy, and while the flags would change without a beat. A beat opens the gate
through the merge valid. The registers added to each RN DAT channel are
listed below.

==================  ====  =====  ===================================================
Register            Bits  Reset  Content
==================  ====  =====  ===================================================
``res_r``           4     0      Credits reserved for line-buffer data
``room_r``          1     0      Room flag, ``o_buf_crd_room``
``room_q``          1     0      Room flag of the previous cycle
``take_q``          1     0      Take of the previous cycle
``open_r``          1     0      Unreserved beats may leave, ``o_unreserved_ok``
``turn_r``          1     0      The room flag has its turn
``given_r``         4     0      Unreserved beats sent with the room flag low
``span_r``          2     0      Turns without a take, doubling ``given_r``'s limit
==================  ====  =====  ===================================================

The reserved count fits in four bits. Credits are committed only while
``BEATS`` of them are spare, so the committed count never exceeds the 15
credits that a channel can hold, and a deactivation only lowers the held
count.

The flag logic adds the take, which comes from a kh_dbuf register, to the
registered counts and compares the sum with the held credits at five
offsets. An unreserved beat of the cycle only selects between adjacent
compares, so the merge's arbiter and the transmit channel's ready stay off
the compares. The copy of the compares that feeds the clock gate leaves the
take out, because a take opens the gate by itself. Both flags leave from
registers, and the merge masks its requests with the unreserved flag at one
gate. Synthesis of kh_link alone at the slow corner, with 30 percent of the
period taken on each side of every port, leaves 794 ps of slack into the
reservation registers and 681 ps into the transmit gate enables. The worst
path of the block, with 98 ps of slack, is the memory data bypass from input
to output, where the unreserved flag masks the DMT requests.

The signals added between the transmit channel and the data merge are
listed below.

=========================  =================  =========  ===============================================
Signal                     Module             Direction  Meaning
=========================  =================  =========  ===============================================
``i_take``                 kh_link_tx_chan    in         Take of ``BEATS`` reserved credits
``i_back``                 kh_link_tx_chan    in         Reserved credits handed back, 0 to ``BEATS``
``i_reserved``             kh_link_tx_chan    in         The offered beat is line-buffer data
``i_unreserved_wait``      kh_link_tx_chan    in         A memory or forwarded beat waits
``o_unreserved_ok``        kh_link_tx_chan    out        Memory and forwarded beats may leave
``o_room``                 kh_link_tx_chan    out        Room flag
``o_reserved``             kh_link_dat_merge  out        The granted beat comes from the line-buffer
                                                         FIFO
``o_unreserved_wait``      kh_link_dat_merge  out        A DMT or forward FIFO holds a beat
``i_unreserved_ok``        kh_link_dat_merge  in         DMT and forward FIFOs may take part
=========================  =================  =========  ===============================================

The channel asserts that a take follows the flag and the spacing, that the
reserved count never wraps, that the committed credits exceed the held ones
only after a credit return, that a line-buffer beat leaves only with a
reservation, that an unreserved beat leaves only on a spare credit, and that
every reservation register holds while its gate is closed. Its formal
proofs are given in section 12.1.

``make test-link`` runs ``tb_link_reserve`` on the whole kh_link with a
model of the tracker, the line buffers, the memory requester and the RN
partners. Its directed cases send a reserved line while memory data of the
same port waits, hold memory data at credits equal to reservations, free
credits by a back and by a half-sent line, deactivate a port with a
reservation outstanding and grant the credits back one at a time, and pass
a memory beat in its arrival cycle with credits spare. The short-credit case
and random traffic on every port, with ports that withhold their credits and
a deactivation of all links every 3,000 cycles, follow. At the end each case
checks that every beat arrived in order, no reservation is left, and the
egress enable stays low while idle.

4 Request pipeline and latency
==============================

A request is admitted, allocated, checked for hazards and looked up in a
fixed pipeline. The unloaded timing is given below, counted from the cycle
in which the REQ flit is valid at the port (cycle 0) to the cycle in which
the outgoing flit is valid at its port.

=====  ==========================================================================
Cycle  Action
=====  ==========================================================================
0      REQ checked, classified and captured in a head slot of its ingress buffer
1      kh_admit picks a request per lane from the stored bits and checks the
       class limit. The ready moves a slot valid bit and the older-slot register
2      kh_pocq allocates an entry and searches the CAM. A read issues its
       speculative ReadNoSnp
3      The entry of a line with no owner requests its lookup, which enters
       its SF bank queue. kh_mem registers the read
4      SF macro read (L1). kh_mem takes a slot, and the ReadNoSnp is valid
       at the SN-F (target 6)
5      SF tag compare and decision (L2), result registered
6      Lookup result decides the first snoop and its buffer, decision registered
7      Snoop enters its target queue from the register, buffer bound
8      Snoop valid at the RN-F (single-owner hit target 8)
=====  ==========================================================================

The request checks and the class compare sit on the port's input path in
cycle 0, beside the credit count, so classifying at ingress adds no cycle.
The lookup leaves from the entry's own state, so it follows the allocation
by a cycle. The single-owner hit therefore meets its limit of 8 cycles with
no margin, and any further register on that path breaks it. Both figures are
measured by ``make test TESTS=test_latency`` (4 cycles to the ReadNoSnp, 8
to the forwarding snoop).

Admission has two lanes, each allocating one entry per cycle with its own CAM
search port. Lane 0 takes reads, writes, atomics and maintenance. Lane 1
takes Evict, WriteBackFull, WriteCleanFull, CleanUnique and MakeUnique, which
need no speculative read. When both lanes carry the same line in one cycle,
lane 0 is older. Two lanes are needed because a reading RN-F in steady state
sends one Evict or CopyBack per read, so 85% of the memory read bandwidth
needs about 1.7 requests per cycle. Each SF bank accepts one operation per
cycle from its queue.

The first snoop of a flow is decided from the lookup result alone and
issued into kh_snp in the next cycle, with priority over flow-engine
requests. The lookup carries the request fields that the decision needs
(``kh_sf_carry_t``), so no entry state is selected by context on this path,
and only a one-hot decode of the context is ANDed with the entries' ready
bits. The snoop payload, the buffer allocation and the forward choice are
registered, so kh_snp's queue write and kh_dbuf's allocation start from
flops. The line buffer, when one is needed, is bound in the cycle the snoop
is issued, and this path is taken only while a buffer is certain to be free
one cycle later, after an engine allocation of up to three buffers in the
decision cycle. A buffer that sends data to the requester also needs the
requester's credit room (section 5.2) in the decision cycle. The port must
have been offered no send allocation in the cycle before and have no send
request that the buffer arbiter may offer in the decision cycle, so that the
port's takes stay at least three cycles apart. Nothing is bound while a
first waiter is set. Later snoops go through the flow engine. A read's forwarding snoop is chosen only on this path, and
only while the requester's forward FIFO has room for a line. The room is reserved in the decision cycle, so
one decision a cycle sees every earlier reservation. When a held engine
grant blocks the registered snoop, the entry sends the same snoop, forward
fields included, through the flow engine. A read whose snoop goes through
the flow engine from the start uses the non-forwarding snoop.

4.1 Read bandwidth
------------------

The read bandwidth target (interface specification, section 12.2) depends on
how long each read holds its tracker entry, because 64 entries must cover
every read in flight. The measured stream is all in the low class, so its
reads and their Evicts share at most 60 entries. The table below gives the
mean time of each stage of a ReadShared in the measured window of seed 1 of
``make bandwidth-seeds``, which reached 0.866 of the SN-F read data
bandwidth against a target of 0.85. Allocation and release are taken from
``trk_valid``, and the entry from the ``dbid`` of CompData.

==============================================================  ==========
Stage                                                           Cycles
==============================================================  ==========
Allocation to ReadNoSnp at the SN-F port                        1.2
ReadNoSnp to the first SN-F data beat                           43.3
First SN-F beat to the last CompData beat at the requester      3.4
Last CompData beat to CompAck at the home node                  1.0
CompAck to the entry's release                                  2.0
Release to the entry's next allocation                          7.3
RetryAck to PCrdGrant                                           41.1
PCrdGrant to the re-sent request                                1.4
==============================================================  ==========

The data stage is at its floor of three cycles (the SN-F ingress slot,
kh_mem's output register and the second beat) in most reads, because a beat
that finds its direct egress FIFO empty is sent from kh_mem's output
register without a cycle in the FIFO (section 3).

The head slots of section 3 present every flit to kh_admit in the same cycle
as the single head register did, so no stage of the breakdown depends on
them. ``make bandwidth-seeds`` repeats the measurement on seeds 1 to 10 and
prints each seed's fraction and the lowest.

5 Tracker
=========

Each entry of kh_pocq holds the request, its flow state, the buffers it owns
and its lookup result. The entry index is the DBID given to the requester and
the TxnID of its snoops. A victim-buffer entry ``v`` uses context
``NUM_TRK + v``. Entries are allocated in one cycle from a free list.

The hazard CAM compares each new line with every active entry and every
victim-buffer line, and every opcode takes part. One transaction per line is
active. A request that matches is appended to that line's wait list (a next
pointer per entry and a tail flag), so waiters start in arrival order. When
the owner releases, one arbiter in kh_pocq passes the line to the head of its
wait list, tracker entry or victim, in the same cycle.

The flow engine is a state machine per entry. It raises requests to the
shared resources (SF bank, kh_snp, kh_mem, response egress, kh_dbuf), each of
which grants one entry per cycle round-robin, and takes completion events
tagged with its context. An entry releases when its completion has been
sent, its CompAck has arrived when expected, its buffers have drained, every
SN-F write it issued has its Comp and every snoop has been answered. A
missing required CompAck is logged and not awaited. The line stays locked
until CompAck, so no snoop reaches a requester before its data or Comp. An
entry's clock enable is formed from its own state and from registered
inputs, and is high in every cycle in which its state can change (section
10).

A CompAck releases its entry in the cycle it arrives. An Evict sends its
Comp as soon as it is the active transaction on its line, beside its lookup,
because nothing in the lookup result changes the Comp, and it releases when
the lookup result returns. Its line stays locked until then, so a later
request to the line still looks up after the snoop filter was updated.

An entry is closing when all that remains before its release is the
requester's CompAck, which the home node always accepts. The tracker counts
the closing entries beside the free count, from the same registered state
and leaving out entries that release in the cycle, so no entry is counted
both free and closing. A closing entry stays closing until it releases, and
an assertion in each entry checks this, because admission relies on it.

The payloads of the lookup, memory and response requests are taken
through a one-hot select on each arbiter's grant, so no index encoder lies
between an entry's state and its port. Memory read decisions, memory writes
and buffer reads then leave from an output register, which its arbiter
refills in the cycle it empties. The read request itself is not
registered, because it is on the ReadNoSnp latency path. The free and low-class counts move
by the cycle's allocations and releases rather than being counted afresh,
and assertions compare them with the free list.

Each SF bank has its own round-robin arbiter over the entries. Its pointer
moves past a grant in the cycle the grant is first presented, and a grant
that the bank does not accept is held until it is, so a waiting lookup sees
every other entry accepted at most once before its own. The arbiter adds no
register to the lookup path. The resulting bound on the wait, and the nets
that show it, are given in interface section 13.1. Two assertions check it:
``a_lkup_fair`` in kh_pocq_issue counts the other grants and holds whatever
the bank does, and ``a_lkup_wait_bound`` in kh_hnf counts the cycles against
the real banks.

5.1 Modules
-----------

The tracker top, kh_pocq, decodes the completion events, instantiates the
entries and victim contexts, and connects the modules listed below. Each
resource that the entries share is granted round-robin by an arbiter of its
own, most of them instances of ``kh_pocq_arb``. The write, decision, send,
monitor and atomic arbiters of kh_pocq_issue pick in two levels, as
described below the table.

================  ==================================================================
Module            Holds
================  ==================================================================
kh_pocq_entry     Request, flow state and release rules of one tracker entry
kh_pocq_victim    Back-invalidation of one victim-buffer line
kh_pocq_cam       Line hazard CAM and same-line wait lists
kh_pocq_free      Free list, entry allocation, free, low-class and closing counts
kh_pocq_order     RN-I ordered write stream tails and the status of each predecessor
kh_pocq_direct    Direct snoop decision and register, forward FIFO room, credit
                  room flags per context, first waiter, snoop and buffer arbiters
kh_pocq_issue     Lookup, memory, buffer read, atomic, monitor and response arbiters,
                  output registers of decisions, writes and buffer reads
kh_pocq_err       Error report arbiter and per-port stray CompAck counts
kh_pocq_arb       Round-robin arbiter with a first request and an optional hold
================  ==================================================================

The write, decision, send, monitor and atomic arbiters each span every
entry (every context for writes), and their payload select is wide. Each group of eight
entries offers one candidate, its lowest request at or above the pointer or
else its lowest request, and selects that candidate's payload while the
groups are ranked, so the wide select waits only for the group pick. The
next pointer is taken from the requests rather than from an encoded grant
index. The grant order is that of one round-robin arbiter over all entries,
which ``a_dec_order``, ``a_wr_order``, ``a_send_order``, ``a_excl_order``
and ``a_amo_order`` check against reference instances of ``kh_pocq_arb`` and
``kh_rr_arb`` built in simulation only. The memory write ready and the
line buffers' send ready are kept out of the requests. Each only takes the
grant and moves the pointer.

Two masks keep a requester that withholds its DAT credits from taking SN-F
slots that it cannot empty (section 9.7). A read in ``RD_DMT`` mode is
offered to the read arbiter only while its requester's DAT room
(``i_dat_room``, the same flag as the buffer arbiter's credit room) is
high, and a read held at the arbiter's output keeps its request (the
arbiter's held grant, ``o_held``). A far atomic that returns data is offered
to the write arbiter only while kh_mem's ``i_amo_busy`` of its requester is low and no
such atomic of that requester was picked in the cycle before
(``amo_pick_r``). ``i_amo_busy`` covers kh_mem's slots and registers and the
tracker's write register one cycle late, and ``amo_pick_r`` covers the
cycle that it misses. Each mask selects a registered flag by the entry's
own port and mode, so it adds one AND gate ahead of the arbiter.
Speculative and buffer reads are never masked. The buffer rule of section
5.2 keeps a requester's second such atomic from its buffers, and so from
the write arbiter, until the first has been released, which is after
``i_amo_busy`` has fallen. The atomic mask is kept as a backstop, which by
that rule never holds a write back.

The monitor arbiter also decodes, for every entry, whether its request sets
a monitor, and the group picks select that flag beside the payload. The
result leaves as ``o_excl_set``, which kh_excl takes for its any flag
(section 8) instead of decoding the selected payload. ``a_excl_set``
checks it against the payload.

5.2 Line-buffer allocation
--------------------------

Each flow allocates its line buffers at once through the buffer arbiter of
kh_pocq_direct, or on the direct snoop path. A flow sets ``send`` in its
allocation when its buffers can carry data to its requester. A send
allocation takes two of the requester's DAT credits with its buffers, which
kh_dbuf reports to kh_link as a take (sections 3.1 and 8). The send flag is
a state bit of the entry, set at allocation from the flow, the opcode and
the far-atomic flag, so the arbiter's requests read registers only. The
flags per flow are given in the table below.

=====================================  ====  ====================================
Flow                                   Send  Buffer use
=====================================  ====  ====================================
ReadOnce, ReadClean, ReadShared,       1     Snoop data sent to the requester
ReadNotSharedDirty, ReadUnique
Near AtomicLoad, AtomicSwap,           1     InitialData sent to the requester
AtomicCompare
Near AtomicStore                       0     Operands and NewData
Far atomic                             0     TxnData and snoop data to the SN-F,
                                             the SN-F sends CompData by DMT
WriteNoSnp, WriteUnique                0     Requester data to memory
CleanUnique, CleanShared,              0     Passed-dirty data to memory
CleanInvalid
CopyBack                               0     Reserve, data to memory
Back-invalidation                      0     Reserve, data to memory
=====================================  ====  ====================================

A flow that holds a send reservation never sends its requester data by
DMT, because DMT beats use only credits that no buffer holds, and the held
credits return only at the free. A read whose snoop brought no data
therefore frees its buffer first and sends its confirm decision only once
its buffer is no longer held, so the credits are handed back before any
memory beat can need them. Every other read that takes a buffer sends its
data from the buffer. A read forwarded by DCT keeps its buffer for data
passed back or a declined forward. Its forwarded beats use unheld credits
and, on a port with only two credits, leave once the read frees its buffer,
which waits only for the owner's response and any write of passed-back data.

kh_link reports per RN port whether a take can be made
(``i_buf_crd_room``). The buffer arbiter offers a send allocation of port
``p`` in cycle ``t`` only if the flag of ``p`` was high in cycle ``t - 1``
and no send allocation of ``p`` was offered in cycles ``t - 1`` and
``t - 2``. A refused offer counts as offered. Send allocations of one port,
and so its takes, are therefore at least three cycles apart, which the
link's room flag needs because it counts a take only from the cycle after
it. Each context registers the flag of its own requester port, and the
arbiter reads that one register per request. The register is loaded low
in a cycle in which its port is offered a send allocation and in the cycle
after, which ``port_asked_r`` marks, so it stays low for the two cycles
after an offer. An entry takes its first flag in its allocation cycle, from its new
port. Allocations without send and reserve users read no flag. The direct
path decides in cycle ``t`` for an allocation in cycle ``t + 1``, from the
flag of cycle ``t``, and passes over a port offered a send allocation in
cycle ``t - 1`` or holding a send request that the arbiter may offer in
cycle ``t``. Its allocation counts as an offer of its context, so the
arbiter keeps the same spacing behind it.

A flow that finds too few buffers free waits, never retried. The first
allocation without the reserve that the buffers free cannot fit becomes the
first waiter. While it is set, the arbiter offers only the waiter and the
reserve users, and the direct path binds no buffer, so every buffer freed
meanwhile stays for the waiter. The waiter is cleared on its grant, on its
entry's release, and for a send waiter when its port's credit room falls. A
waiter without credit room could not be offered, so it gives up its place
and competes again later. Only entries allocate without the reserve, so the
waiter is one of the 64 entries. A refusal and a direct decision never fall
in one cycle, because a refusal needs at least 26 buffers in use and a
decision at most 24. The registers of the credit room and the waiter are
given in the table below.

While a waiter is set, a reserve user is offered only while reserve users
hold fewer than ``DBUF_RESERVE`` (4) buffers, so the buffers held by other
flows only fall and the waiter fits once the flows ahead of it have freed
theirs. Without a waiter a reserve user may take any free buffer. The
buffers of reserve users are counted as the buffers in use are. The grant
and free of a cycle are registered (``resv_take_r``, ``resv_free_r``) and
added to ``resv_used_r`` one cycle later. The room flag is registered for
the next cycle from that sum and cannot see the reserve grant of its own
cycle, so it is high only while the sum is below ``DBUF_RESERVE - 1``, and
reserve users reach the full reserve while a waiter is set only by grants in
consecutive cycles. The flag has one copy per group of 16 contexts
(``resv_room_copy_r``), as the waiter flag has, and the request mask lets a
reserve user pass the waiter term only through it.

A far atomic that returns data is offered for buffers only while no other
such atomic of its requester is past its buffer grant. Its CompData waits in
an SN-F slot for the requester's DAT credits, and the write arbiter admits
one per requester (section 5.1), so a second one holding buffers would keep
them until the first ends. Each entry reports the flow (``o_amo_far``) and
the flow past its grant (``o_amo_held``) from its own registers, and stays
valid until the CompData has been sent. kh_pocq_direct registers the held
flags per port (``amo_held_r``) and the port of a far atomic granted in the
last cycle (``amo_gnt_r``), which covers the cycle after the grant, before
``amo_held_r`` has the entry's flag. A waiter is never held back by this mask, because while it waits no
other entry is granted without the reserve, and the direct path binds no
atomic. ``a_amo_waiter_open`` and ``a_amo_not_direct`` check both, and
``a_amo_one_held`` checks one such atomic per port past its grant.
``a_amo_not_direct`` holds by the plan table, which gives an atomic no
buffer at its lookup, and guards that table.

================  =====  ========================================================
Register          Bits   Content
================  =====  ========================================================
``wait_any_r``    1      A waiter is set. The only bit loaded from the refusal
``wait_ctx_r``    64     Entry of the waiter, one-hot
``wait_port_r``   4      Requester port of the waiter
``wait_send_r``   1      Send flag of the waiter
``ctx_room_r``    80     Credit room of each context's requester port
``port_asked_r``  16     Ports offered a send allocation in the last cycle
``resv_used_r``   6      Buffers held by reserve users, up to the last cycle
``resv_take_r``   1      A reserve user was granted in the last cycle
``resv_free_r``   1      A reserve user freed its buffer in the last cycle
``amo_held_r``    16     Ports with a far atomic that returns data past its
                         buffer grant
``amo_gnt_r``     16     Port of a far atomic that returns data granted in
                         the last cycle
================  =====  ========================================================

While no waiter is set, ``wait_ctx_r``, ``wait_port_r`` and ``wait_send_r``
load the context, port and send flag of every offer, so the refusal reaches
only ``wait_any_r``. These registers are behind the tracker's shared
gate. They change only while an allocation is offered or a waiter is set,
and an offer or a waiter always has a valid context, which keeps the shared
enable high. ``port_asked_r`` is part of the busy output of kh_pocq_direct,
which the shared enable takes. ``a_cg_hold_waiter`` and ``a_cg_hold_room``
check them, and ``a_cg_hold_reserve`` checks the reserve count and its flag
against the same enable. ``amo_held_r`` and ``amo_gnt_r`` are part of the
busy output of kh_pocq_direct, and ``a_cg_hold_amo`` checks them.

The tracker is the only allocator of line buffers, and it counts the buffers
in use exactly as kh_dbuf does, so it forms the grant of every context
itself. Each context's fit is taken from the count at the start of the
cycle, its own request size and its reserve flag, ahead of the arbiter, and
the grant to a context is its arbiter grant ANDed with its fit. A direct
allocation always fits, because its decision keeps room for it. The grants
to the entries, the first waiter and the count of buffers taken therefore
never wait for the grant of kh_dbuf, which only assertions read (among them
``a_grant_counted`` and ``a_refusal_counted``).

The waiter flag and the direct allocation flag each have copies, which load
the same value in the same cycle and carry the ``keep`` attribute, so
synthesis does not merge them. The request mask of each group of 16
contexts reads its own copy of the waiter flag (``wait_any_copy_r``). The
direct allocation flag has one copy for the first grant of each group of 16
entries (``dbuf_first_r``), one for the payload select (``dbuf_pay_r``) and
one for the port offer (``dbuf_offer_r``), so the fan-out of each flag on
the allocation path is split among its copies. The copies are behind the
tracker's shared gate with their flags, and ``a_copies_equal`` checks every
copy against its flag in every cycle, so the hold assertions of the flags
cover the copies too.

The assertions below check the allocation rules in simulation.

===========================  ===================================================
Assertion                    Checks
===========================  ===================================================
``a_send_room``              A send allocation follows a cycle in which its port
                             had credit room
``a_send_spaced``            Send allocations of one port are at least three
                             cycles apart
``a_send_not_reserve``       No allocation both sends and uses the reserve
``a_victim_reserve``         Back-invalidations use the reserve and do not send
``a_waiter_alone``           While a waiter is set, every offer without the
                             reserve is the waiter's
``a_waiter_alone_granted``   While a waiter is set, every grant without the
                             reserve is the waiter's
``a_waiter_requesting``      The waiter is one entry, valid and requesting
``a_waiter_request_kept``    The waiter's request keeps its port and send flag
``a_waiter_no_decision``     No refusal in the cycle of a direct decision
``a_reserve_waiter``         While a waiter is set, a reserve user is granted
                             only while reserve users hold fewer than
                             ``DBUF_RESERVE`` buffers
``a_amo_one_held``           At most one far atomic that returns data per port
                             is past its buffer grant
``a_amo_waiter_open``        The waiter is never masked by the far atomic rule
``a_amo_not_direct``         The direct path binds no far atomic
``a_refusal_counted``        kh_dbuf refuses an allocation without the reserve
                             exactly when the tracker's count cannot fit it
``a_grant_counted``          The tracker grants an offer exactly when kh_dbuf
                             grants it
``a_copies_equal``           Every copy of the waiter and direct allocation
                             flags equals its flag
``a_dmt_without_buffer``     No confirm decision or DMT read while the entry
                             holds a buffer (kh_pocq_entry)
``a_send_flow_sends``        Only a send flow sends from its buffers
                             (kh_pocq_entry)
===========================  ===================================================

The tracker unit testbench models the link's room flag from two credits
held per send allocation until its free. It checks every allocation's send
flag, the free credits of every send allocation, that no two send
allocations of one port fall in consecutive cycles, and that no read is
confirmed or read by DMT while its buffer is held. Its cases
``first_waiter_order``, ``first_waiter_credit_loss``,
``first_waiter_copy_back_stream``, ``credit_room_gating``,
``credit_room_one_line`` and the four ``atomic_send`` cases cover the first
waiter, the loss of its place, the reserve users' limit beside it, the
credit room on both paths and the send flags of atomics. The random cases
add atomics and give some ports credits for one or two lines only.

6 Admission, QoS and retry
==========================

A request is in the high class when its QoS is at least a register
threshold (reset 8). The class is decided as the flit enters its ingress
buffer and is stored with it (section 6.1). The reserve (reset 4) caps the low class at
``NUM_TRK`` minus the reserve, counting entries allocated to it and entries
reserved for its credits. High may use any free entry and wins arbitration.
Every N-th freed entry (register, reset 4) goes to a waiting or owed
low-class request, so sustained high-class traffic cannot starve the low
class. Ports within a class are served round-robin.

A request that cannot get an entry receives RetryAck with its class, and the
port's owed count for that class is incremented. RetryAck has its own picker
and never takes an allocation slot, so a saturated tracker does not halve
admission. A freed entry that a class is owed is reserved and a PCrdGrant is
sent to the next owed port of that class. The credited resend takes the
reserved entry and is never retried.

Credits are granted against free and closing entries together, less the
credits already granted, so a PCrdGrant can leave up to a CompAck delay
before its entry frees and the resend meets the entry about when it frees.
A credited resend is allocated only onto an entry that is free in that
cycle, and otherwise it waits unaccepted in its ingress queue. Fresh
requests take only free entries beyond every granted credit, and are retried
otherwise. The low-class token counts entries when they free, not when a
credit is granted against them, so a grant made against a closing entry
counts toward the low-grant period in the cycle its entry frees. The
invariant that every granted credit is backed by a free or closing entry is
asserted in kh_admit.

A PCrdGrant for a port whose response FIFO is empty is presented to the
egress in the cycle it is granted, and is queued only when the egress does
not take it. RetryAck and error completions always pass through the FIFO.

Owed ports of both classes are granted before fresh requests take the
entries that are left, so the grant decision reads registers only and the
request flits do not reach the credit counters. For the same reason a
RetryAck is added to the owed count one cycle after it is sent, and a spent
credit leaves the granted and reserved counts one cycle after its resend is
accepted. The credit check subtracts that pending credit itself. The entry
budget instead leaves credited allocations on ``o_alloc`` out of its count
of allocations in flight, and adds back a credit spent by an error
completion from a flag register, so no count of spent credits lies on the
path to the request ready. No credit is spent twice and no entry is counted
twice, which ``a_spent_from_outputs`` checks against the spent credits.
The reserved counts and that flag reach the budgets through two claim
bases, which are registered a cycle ahead. The claimed base is the sum of
both reserved counts less a credit spent by an error completion, and the
low-class spare base is the tracker size less the low reserved count plus a
low-class credit so spent. Both are formed from the next values of the
reserved counts, once for each outcome of the spent-credit flag, and the
flag selects last, because it comes late through the error completion pick.
In the cycle only the allocations on the output registers are added to the
bases, ahead of the budget compares. ``a_claim_bases`` checks the bases
against the plain sums in every cycle. They are behind the admission gate
and in its hold assertion (``a_cg_hold_credit``).
Each budget is saturated to 0 to 3. Its register terms and constants are
summed apart from the tracker's counts, and the budget is formed from two
compares of the count with that sum and from the low two bits of their
difference, so a count passes at most one adder and a compare on its way to
the ready. ``a_budget_sums`` checks every budget against its plain sum. The
picked request is taken from its port through a one-hot select on the
round-robin grant, and so are the address and legal bit of a rejected
request. The far-atomic region is checked on every port in parallel with
the pick. Bad requests, and a request with
AllowRetry clear and no credit, are completed by kh_admit with NDERR and take
no entry. Requests are held while the SF initialization sweep runs.

6.1 Ingress bits
----------------

kh_link forms five bits from every REQ flit in the cycle it arrives, from
the flit, the port type and the threshold, and writes them with the flit
into its head slot or ring entry. They are the fields of ``kh_req_tag_t`` in
``kh_pkg`` and are listed in the table below. The legality check moves from
kh_admit into ``kh_pkg`` (``kh_req_legal``) and is otherwise unchanged.

===========  ==================================================================
Field        Value
===========  ==================================================================
``legal``    Opcode, size, alignment and ``snoopable`` agree with the port type
``resend``   ``allow_retry`` clear
``high``     ``pcrd_type[0]`` for a resend, otherwise ``qos`` at least the
             threshold
``lane1``    The opcode is taken by lane 1
``pcrd_ok``  ``pcrd_type`` names class 0 or 1
===========  ==================================================================

kh_admit completes each head's state from these bits and its own registers.
A head is rejected when it is not legal, or when it is a resend and
``pcrd_ok`` is clear or its port has no credit left of class ``high``. The
credit left per port and class is compared from ``granted_r`` and
``consume_r`` alone, so the stored class only selects between two such
compares. The
lane and class masks, the RetryAck's ``pcrd_type``, the class of the owed
credit, the error kind (``EVT_ERR_BAD_REQ`` when not legal, otherwise
``EVT_ERR_NO_PCRD``) and the low-class demand of the token all read the
stored bits. A request therefore has one class from its arrival until it is
allocated, retried or completed with an error.

The threshold reaches the compare of every RN port directly from the
register block's output register. A write of ``QOS_HIGH_MIN`` classifies
every request whose flit arrives from the cycle after the write's APB access
phase. A request that arrived earlier keeps its class, also while it waits
in its ingress queue during the initialization sweep or behind a credited
resend. A resend takes the class of its credit whatever the threshold. The
far-atomic region is still checked at admission, because it feeds only the
allocation register and not the ready, so region changes keep their timing.

The ingress bits are stored only for flits that take a slot. A link-credit
return is never written, and a flit that uses a credit in DEACTIVATE is
classified and admitted like any other. Reset clears the valid bits, the
older-slot register, the ring pointers and the counts, and never the flits,
their bits or the held ingress bits, which are read only behind a valid bit.

6.2 Ready path
--------------

The ready path starts at flops only: the held ingress bits, the slot valid
bits, kh_admit's credit registers, the tracker's free, low-class and closing
counts, and the response FIFO levels. It runs through the entry budget, the
class order, the two lane arbiters and the retry and error pickers to
``o_req_ready``. In kh_link the ready reaches, per port, the two slot valid
bits, the older-slot register, the held ingress bits, ``count_r`` and, at
the last gate, ``offer_r``. It loads no flit register and no ring pointer,
and no flit field lies on it.

The credit check of a resend (``credit_left``) compares the port's granted
credits with the one credit that may have been spent in the last cycle. It
is formed as a test of the count for zero and for one, because a compare of
the two counts is built as a carry chain of the count's width in front of
every port's reject and usable bits.

The fresh allowance of each lane and class depends on the budgets left by
the credit grants, which come from registers and the tracker's counts, and
on which lanes and classes hold a fresh request, which comes from the
heads. The four passes in class order are formed for each of the 16 sets of
wanting lanes and classes, and the set formed from the heads picks one of
them last, so the heads pass one 16-way select on their way to the lane
arbiters.

7 Snoop filter
==============

The filter is inclusive. Each entry holds a tag, an eight-bit presence
vector and a unique bit, protected by a SECDED code of 7 bits over 36 data
bits (39 in the reduced build). An entry is valid when a connected presence
bit is set. S means every copy is clean and memory is current, and U means
one RN-F holds the line and may hold it dirty. No RN-F is ever given a
shared-dirty or partial-dirty line, so the two states are exact.

The bank is line-address bits [1:0]. Each bank has four single-port macros,
each holding four ways of a set per row together with three in-row
pseudo-LRU bits and their parity. The three top-level pseudo-LRU bits of each
set, which choose the macro, are flops. Only the macros of enabled ways are
read, so a lookup costs 4, 2 or 1 macro enables with 16, 8 or 4 ways.

Every change to the filter is made by the lookup that decides it. A bank
pipeline reads the row (L1). It compares tags on the raw data while the
syndromes are checked, and picks the lowest free way and the pseudo-LRU
victim in parallel with the compare (L2). It encodes only the changed entry,
merges it into the row and writes the one changed macro row (L3). A lookup
that changes nothing writes nothing, and the in-row pseudo-LRU bits change
only with an entry write. A hit also points the set's flop bits away from its
macro, which costs no macro enable. A write holds its macro for one cycle and stalls a read of that
bank in that cycle. Rows being written are forwarded, unencoded, to younger
lookups of the same row, so no lookup sees a stale row.

A correctable error is corrected and written back, and the lookup is replayed
from the corrected row held in the bypass, never by reading the macro again,
so a stuck bit cannot loop. An uncorrectable entry has an unknown tag. Its
set is recorded in a per-bank table of four damaged sets (the whole bank once
the table overflows), the entry is dropped and the interrupt raised. A miss
in a damaged set, including the miss of the detecting lookup and misses
during sweeps, reports every connected RN-F as present and unique with the
damaged flag set, and the flow then snoops all of them with an invalidating
snoop and never forwards. Records are cleared only by reset.

An allocation into a set with no free enabled way evicts the pseudo-LRU way
into the 16-entry victim buffer. The victim line enters the hazard CAM in the
cycle of the eviction, bypassed into that cycle's compares. It becomes the
owner of its line if the line has none, and otherwise is inserted directly
behind the owner, ahead of any waiters. A back-invalidation starts only when
its victim owns the line. It sends SnpCleanInvalid to the holders, writes
dirty data with WriteNoSnpFull, waits for the Comp and hands the line on.
Four line buffers and four write slots per SN-F port are kept for these
writes and for CopyBacks.

kh_sf registers the victim it hands to the tracker together with copies of
its line for the CAM's line compares, one per 16 contexts
(``VICTIM_COPIES``, which kh_hnf sets to ``SF_VICTIM_COPIES`` of
``kh_sf_pkg``, five in the full build and two in the reduced one). Each
group of 16 CAM contexts, tracker entries and victim contexts alike,
compares against its own copy. The copies carry the ``keep`` attribute, so
synthesis does not merge them with the line of ``o_victim``. They load with
the victim, behind the SF shared gate, and ``a_victim_copies`` in kh_sf and
in kh_pocq_cam checks them against the victim's line.

A lookup also searches the victim buffer. Only the owner that a victim sits
directly behind may take it back, and only before its own lookup. The lookup
then uses the victim's presence and state as its hit and the victim leaves
the wait list. A take-back whose allocation evicts another way places that
new victim in the victim-buffer entry it has just emptied, in the same cycle,
so a take-back never needs a free entry. Any other lookup that needs a victim
while the buffer is full is replayed once to its tracker entry, which
re-queues it when an entry frees.

The tracker also re-queues every waiting lookup when its three-bit replay
tick completes, because a free can come before the replay arrives. The tick
advances only in cycles in which at least one entry waits for a replay, and
the wake follows in the cycle after it reaches seven. It is zero after reset
and wraps to zero in the cycle of its wake. If a free has already re-queued
every waiting lookup, the tick stops at seven and its wake stays high until
the next replay. A lookup whose replay finds the tick at zero, and which no
free wakes, therefore raises its lookup request again in the ninth cycle
after its replay result, however long other entries have been valid.

Sweeps (initialization, disconnect clean-up, way shutdown) are operations in
the same bank pipelines, and are therefore ordered with lookups and see the
same bypass. The initialization sweep writes every row of every macro to
zero, one row per cycle in every macro at once, and requests wait in their
ingress FIFOs until it ends. A background sweep enters L1 as a lookup of row
``r`` with its own step kind, reading one macro. It takes the bank when the
queue is empty or when four lookups have gone ahead of it. Node and clear
steps never revisit a position, so the sequencer moves on when a step is
issued and the next step follows it through the pipeline, seeing its write
through the bypass. An evict step may have to repeat its row, so the
sequencer moves on only when the step is decided and the next step waits for
that. L2 computes the swept row beside the lookup logic, L3 re-encodes the
changed ways with four encoders and writes the macro, and a row with an
error is repaired first as for a lookup. The L3 merge takes the swept row
under a select held, for each macro, in one flop per way and one for the
in-row pseudo-LRU bits, loaded from the sweep write and the macros it writes
(20 flops per bank). The flops carry the ``keep`` attribute, and
``a_sweep_select_copies`` checks them against the sweep flag and the macro
write enables. An evict step hands its entry to the victim-buffer arbiter
like a lookup's victim and writes the row without it only when granted. The
sweep's last row and last back-invalidation count as completions for idle
gating.

Hits are searched in the macros read (``i_macro_read``), while free ways and
pseudo-LRU victims are taken only from the macros open to allocation
(``i_macro_alloc``). Both masks are sampled when a lookup enters L1, so a
lookup that entered before allocation stopped may still allocate in a
leaving macro. The evict sweep is asked for in the cycle after the mask
drops and reaches the bank two cycles later, by which time that lookup has
written its entry or is in L3, where the sweep's read is stalled or
bypassed. A requester that is not connected is given no presence bit.

Each bank counts the entries with a presence bit set from the raw bits it
writes, and kh_sf adds the four counts into a register. The running count
drifts when an uncorrectable entry's raw presence bits were wrong, because
the entry is counted out from what it read as. Every node sweep therefore
also recounts its bank. Each step adds the entries of the row it leaves
behind, a count event in a row and macro at or before the last decided step
is applied to the recount as well as to the running count, and the recount
replaces the running count when the sweep ends. The events and the sum are
each registered once, so the count lags the lookup by two cycles after its
result.

A bank forms its write, bypass and pipeline decisions as if its victim were
placed, and ANDs in the victim grant last, because the grant comes from the
arbiter that all four banks share and arrives after their own compares.

8 Snoops, memory and line buffers
=================================

**kh_snp.** A snoop group is identified by its context. The flow gives the
snoop type, the target vector and, for a forward, the requester. Targets are
the presence vector of the lookup or victim, which the snoop filter masked
by the connected RN-Fs, without the requester, except for atomics, whose
requester is snooped too. kh_snp does not mask them again. A node that
disconnects after its lookup counted it is still snooped, because kh_pocq
reports every node that a result, an arriving victim or a waiting snoop names
(``o_snp_pending``) and kh_snp adds that to ``o_outstanding``, which holds
the node in DRAIN. A finished group is registered before the completion
arbiter picks it, so a group's completion leaves two cycles after its last
answer. Any flow that snoops a U
holder owns a line buffer before the snoop is sent. The group is pushed into
per-target queues in one cycle and each SNP channel drains its queue
independently. kh_snp counts responses, steers snoop data beats into the
group's buffer and reports whether data arrived, whether it was passed
dirty, whether the target kept a copy and whether a forward was made. A
forwarding snoop goes only to a single U owner and carries the requester's
node and TxnID, which the per-target queues hold with the snoop. The owner's
CompData is routed by kh_link to the requester's DAT output and never enters
a line buffer. A forward cancels the speculative read and sends passed-back
dirty data to memory. An owner whose line crossed its own CopyBack declines,
the flow then uses the snoop data or the memory read, and kh_pocq returns
the forward FIFO room it reserved.

**kh_mem.** The SN-F port is line-address bit 0 XOR bit 8. Each port has 32
slots, four of them kept for writes, and the slot is the SN-F TxnID. Read
data returns to the home node and kh_mem decides each read once, at its
first beat. It sends both beats to the requester as CompData when the flow
has confirmed the read (DMT), into a line buffer when the flow asked for one,
or drops them when the flow has cancelled it or has not decided yet. A
decision that arrives after a dropped first beat is answered with
``MEM_EVT_RD_DROPPED``, and the flow issues a fresh, decided read. A
cancelled read still queued is removed. kh_mem never holds data without a
destination, so SN-F data can never block behind a flow that waits for it.

Tracker reads, decisions and writes are registered at kh_mem's input before
they are steered to a port. A decision that overtakes its read there is
applied to the waiting read, and a cancelled read that never reached a slot
is dropped. ``o_wr_ready`` is registered from the next state of the write
register and of the port slots, so it is a flop and equals the write
register's load condition in every cycle. A read that reaches a
port with an empty request queue is presented to the SN-F in the cycle it
takes its slot, so the input register adds no cycle to the miss latency.

kh_mem takes every SN-F read beat in the cycle it arrives, whatever the state
of its requester. A beat goes straight to the output register when its
destination has room and no earlier beat of its slot is waiting. Otherwise
its data is parked in a RAM of two rows per slot (64 rows of 256 bits), its
poison and RespErr in flops, and it is drained later, oldest beat of a slot
first, in the order the SN-F returned them. The room of an RN port is the
count of its DMT egress FIFO, reported by kh_link, plus the beats already
picked for it, so a beat sent to the egress is always accepted. A beat that
passes straight through sees this room exactly. The drain arbiter reads it
from a register, in which a beat the FIFO sent is seen a cycle late. While
any parked beat can go, the output is fed from the parking RAM alone, one
beat a cycle with the slots taken round-robin, and new beats park behind it,
so a backlog drains at the full rate of the port. A requester that withholds
its DAT credits therefore keeps only its own beats parked, and the SN-F port
goes on at its unloaded pace. The cost is the parking RAM of each port and a
second and third egress FIFO per RN port.

The lines of one requester leave one after another. The first beat of a
slot to leave, from the drain or straight through, needs room for one beat
and no other line of that requester half sent on the port, so a requester
has at most one half-sent line per port. The rule covers a far atomic's
CompData as well. A half-sent line is the one line of a withholding
requester that cannot be reclaimed, because one of its beats has gone.
Requiring room for both beats instead would keep even that line whole, but
a new line would then wait for its requester's FIFO to empty, which costs
read bandwidth.

Parked lines still hold their read slots. Each RN port of an SN-F port
counts the consecutive cycles in which it has a first beat parked that may
not leave (``starve_r``), up to ``SN_STARVE_CYCLES`` (16), and the count
restarts from zero once no such beat waits. When the count is full, a slot
of that requester with both beats parked is stuck. While a request in
kh_mem's read or write register waits for room at the port, the port
reclaims its lowest stuck slot that holds a confirmed read. The parked beats
are cleared and the slot is marked dropped, and it retires once
``MEM_EVT_RD_DROPPED`` has gone out, so the flow reads the line again
(interface section 6.1). A write or far atomic is never reclaimed, because
the SN-F has already acted on it. A port has one reclaim in flight at a
time, from the flush until the slot retires. The slot is free three cycles
after the flush at the earliest, and a waiting read can be presented to the
SN-F in that cycle.

The line buffers' write ready comes late, through the source arbiter of the
line buffers and the heads of the link's data receive buffers. It decides
only whether a beat for a buffer leaves the output stage, because a beat
for a requester always leaves. The output stage is loaded from the drain
stage whenever that stage holds a beat, and a beat passes straight through
only with the drain stage empty, so the source of the next beat, its slot
and every field read from the slot table are known before the ready. The
ready then enters the output stage's load, the drain pick, the parking
write, the last-beat flag and the slot table's busy and completion flags at
their last gate. In kh_mem_port the outgoing slot is decoded against the
write flags first, so the last-beat load clears a read slot's busy flag or
sets a write slot's completion flag through one AND.

The room of each RN port for direct data is registered from the FIFO count
and the beats held in the output and drain stages, which are summed and
compared for both outcomes of the cycle's pick. A beat picked or passed
through for the port in that cycle, which comes last through the drain
arbiter, selects between the two compares. The room for a first beat is a
second register, which also needs the requester to have no half-sent line
after the cycle's pick. Both rooms are looked up
by the slot's RN port side by side, and the slot's half-sent flag selects
between them, one mux level ahead of the pick. A stuck slot reads the same
registered line room, so it is never picked in the cycle it is flushed.

The drain arbiter is round-robin over the 32 slots and is written in
kh_mem_drain itself. Its pick is formed in groups of eight: the lowest group
that holds a request, then the lowest request in that group, first among
the requests above the last winner and else among all. The grant reaches
the requester room of every RN port in the same cycle, through the room's
select, so the pick is kept to a few gates instead of a prefix across all
slots. The pointer is taken from the requests, off the pick, and an
assertion compares the grant with the plain round-robin pick.

Writes are WriteNoSnpFull or WriteNoSnpPtl of a whole line with byte
enables. On the SN-F's DBIDResp or CompDBIDResp, kh_mem streams the line
buffer with that DBID. A far atomic takes a write slot and is sent as the
requester's atomic with its own address, size, ``amo_op`` and ``endian``.
On the DBIDResp kh_mem streams the TxnData buffer named in the request. The
CompData of an AtomicLoad, AtomicSwap or AtomicCompare takes the read data
path to the requester as CompData I, with the worse of its own RespErr and
that of the DBIDResp, and raises ``MEM_EVT_AMO_DATA`` once its second beat
has been sent. The Comp of an AtomicStore raises
``MEM_EVT_WR_COMP``. The slot is freed once the TxnData has left and the
Comp or both CompData beats have arrived. ``o_amo_busy`` flags each
requester with an atomic that returns data on the tracker's write register,
in kh_mem's write register or in a slot. The flag is registered, a cycle
late, and the tracker holds a requester's next data atomic for a cycle
after it picks one, so a requester has at most one outstanding.

**kh_dbuf.** 32 lines of 64 bytes are held in a 1R1W RAM of 64 rows of 256
bits, with byte masks and poison in flops. Each buffer records its owner
context and its place (InitialData, TxnData, NewData) in the owner's set, and
a context's buffer is found by comparing all 32, so no array is indexed by a
context. The allocation grant compares the request with free-count flags
formed from the map's registers, and a granted buffer's byte levels and
poison are cleared in the next cycle. Beats are written by DataID in
either order and read out in order. A merge is a read-modify-write of one
beat in which requester write data wins over passed-dirty snoop data, which
wins over memory data and clean snoop data. Each byte holds a two-bit level
of its source, as listed below. A memory write enables only the bytes of the
two upper levels, so data equal to memory is never written back.

=====  ==========  ========================================  ================
Level  Name        Source                                    Written to SN-F
=====  ==========  ========================================  ================
0      Empty       None                                      No
1      Clean       Memory data, clean snoop data             No
2      Dirty       Passed-dirty snoop data                   Yes
3      Requester   Requester write data, NewData             Yes
=====  ==========  ========================================  ================

Poison follows each 64-bit chunk, and a chunk wholly overwritten takes the
poison of the new data. A chunk that holds bytes of the upper levels keeps
the poison of those bytes alone, so clean bytes neither add poison to it nor
keep theirs when upper-level bytes arrive. A memory write clears the poison
of every chunk in which it enables no byte. A flow allocates all its buffers
at once, so no entry holds one buffer while waiting for another.

The three lowest free buffers are picked from the used flags. The owner
context, place and port of a request load into the picked buffers on every
request, granted or not, so their load enables come from the picks alone
and the request's fields are plain data. A buffer's owner is read only
while the buffer is in use, and its port only in the cycle after its free,
ahead of any load, so a refused request leaves nothing that is read. The
buffers that a grant would take are formed from the picks and the request
size, and the grant only qualifies the used flags, the clear mask and the
take pulse.

The merge stage takes the beat's byte level and buffer place from registers
loaded with the beat. They are decoded from the one-hot source grant and
the flit at ingress, so the late path of the read arbiter from the merge
stage starts at these flops. Only requester write data of a context with
three buffers waits for the owner match to choose TxnData.

A flow that can send line-buffer data to its requester sets ``send`` in its
allocation (section 5.2), and its grant holds ``BEATS`` (2) of that
requester's DAT credits in kh_link. The grant loads a pulse for the flow's
port on ``o_crd_take``, seen in the cycle after the grant. In that cycle the
pulse and the lowest buffer of the registered grant mask, which is the
flow's InitialData buffer, set that buffer's owed count to two, so the grant
does not reach the owed counts. No beat can leave the buffer by then, and a
free of the flow clears the count one cycle later still. Every send reads
the InitialData buffer, because an atomic returns the line before the
operation and every other flow has only that buffer. The TxnData and NewData
buffers of an atomic therefore owe nothing, and an atomic takes its credits
once. Each beat that kh_dbuf_rd pushes into a requester's egress FIFO names
its buffer, and the beat pays one owed credit in the same cycle. The free is
registered. In the next cycle the owed count of the freed InitialData buffer
is read from flops and cleared, and it is loaded into ``o_crd_back`` at the
buffer's port, so the credits left unused reach kh_link two cycles after the
free. Allocations without ``send`` (writes, AtomicStore, CopyBacks and
back-invalidations) take no credits, whether or not they use the reserve.
The grant does not look at the credits, because the tracker asks for a send
allocation only while kh_link reports credit room for the port.

A buffer freed in one cycle can be granted again in the next, which is the
cycle in which its leftover is read and its count cleared. The new flow's
count is loaded one cycle later, and the count and port handed back are
those of the old flow, because the port register is overwritten only at the
end of that cycle.

The held-credit registers of kh_dbuf are listed in the table below. All are
behind the line-buffer shared gate, and all but ``free_mask_r``, which is
read only behind ``free_valid_r``, are reset.

================  ==============  =========================================
Register          Bits            Contents
================  ==============  =========================================
``take_r``        ``NUM_RN``      Take pulse of the grant in the last cycle
``owed_r``        2 per buffer    Beats the buffer's flow still owes its
                                  requester (0 to ``BEATS``)
``free_valid_r``  1               Free in the last cycle
``free_mask_r``   ``NUM_DBUF``    Buffers of the last free
``back_r``        2 per RN port   Credits handed back
``back_valid_r``  1               Hand-back loaded in the last cycle
================  ==============  =========================================

The cycles at which kh_link sees each credit event are given in the table
below, with the grant, push or free in cycle t.

=====================================  ============================  ======
Event                                  Seen by kh_link               Cycle
=====================================  ============================  ======
Grant with ``send``                    ``o_crd_take[port]``          t + 1
Beat pushed to a requester             ``o_rn_dat_valid[port]``      t
Free                                   ``o_crd_back[port]``          t + 2
=====================================  ============================  ======

At most one grant and one free are made a cycle, so ``o_crd_take`` and
``o_crd_back`` are each nonzero for at most one port. A take and a
hand-back of one port can fall in the same cycle. The assertions on the
held credits are listed below.

==============================  =====================================================
Assertion                       Checks
==============================  =====================================================
``a_push_owed``                 Every beat pushed to a requester comes from a buffer
                                in use that still owes a beat, on that buffer's port
``a_owed_bound``                No owed count exceeds ``BEATS``
``a_owed_initial``              Only an InitialData buffer owes beats
``a_owed_freed``                A buffer not in use owes nothing, except in the cycle
                                its leftover is read
``a_owed_one_event``            The load of a grant's count, a beat and the free of a
                                buffer in use never fall on one buffer in one cycle
``a_take_one``, ``a_back_one``  At most one port takes or receives credits a cycle
``a_send_port``                 A send allocation names an RN port
``a_cg_hold_credit``            The held credits change only with the shared enable
                                high
==============================  =====================================================

The bound checker ``kh_sva_dbuf`` keeps each context's owed count and port
from the ports of kh_dbuf alone (grants, CompData beats named by their DBID,
frees). Its ``a_crd_take``, ``a_crd_back`` and ``a_crd_push`` check that
every take and hand-back arrives in its cycle with its count, exactly once,
and that no beat is sent for a context with no credit left. An owed count
that never went below zero, and the leftover of each free reported once,
follow from these.

A line sent to a requester is registered, its buffer looked up, and queued
in a send queue of two lines for its RN port. kh_dbuf reports the room of
each queue (``o_send_room``), counting the send in the register, and the
tracker's send arbiter grants only sends whose port has room. The read port
is shared round-robin by the 12 send queues and the two SN-F write queues. A
requester's beat is read only when that port's line-buffer egress FIFO,
whose count kh_link reports, has room for it, and it is pushed into the FIFO
the cycle after the read. A requester that withholds its DAT credits
therefore fills only its own FIFO and queue, and line-buffer data for every
other requester goes on. An
atomic allocates before its speculative read and issues none when its
buffers are not free.

kh_dbuf_rd registers the granted read's buffer and beat with the header,
and takes the line's poison and byte levels by that row in the data out
cycle, not by the granted row in the grant cycle. A write to an SN-F
enables the bytes of the two upper levels, and a beat to a requester every
byte. The line still holds in the data out cycle, because a read is granted
only while no beat of its context is in the merge stage, which
``a_read_line_held`` checks. The row select of the level and poison arrays
is therefore off the grant path, which starts at the send queue heads and
passes the merge hazard compare and the read arbiter.

**kh_amo.** The ALU takes InitialData and TxnData from two line buffers and
writes NewData into a third, so InitialData is never overwritten before its
CompData has been sent. It handles add, bit clear, exclusive or, bit set,
signed and unsigned maximum and minimum at 1 to 8 bytes, swap at 1 to 32
bytes and compare-and-swap at 2 to 32 bytes, in either byte order. Four
region registers (base, mask) choose near or far execution.

The request from the tracker is registered when the unit accepts it,
through a clock gate of its own. It starts its reads in the next cycle, or
moves to a wait register while the previous request's reads are still being
issued. Each request reads three beats in a fixed order: the TxnData beat
holding the operand, the InitialData beat holding it, then the other
InitialData beat.
The pending-request queue holds a request from its first read to its last
beat of read data.

The request at the head of the queue is decoded when its TxnData beat
returns, at least a cycle before its first InitialData beat, so the ALU's
first stage starts from flops. Two byte maps fold the offset, the size and
the byte order into one select per byte: the operand map picks the operand
bytes out of their 64-bit chunk, and the result map puts the result bytes
back. The TxnData beat is held in a register, and both InitialData beats
pass through the same three stages, so NewData leaves in order and the
copied beat marks the end of the request. The decode and the stages are
listed in the table below.

======  ===================================================================
Stage   Work
======  ===================================================================
Decode  Operand and TxnData byte windows, partner half of a compare,
        operand and result byte maps, sign or zero fill, poison chunks
1       Operand bytes picked through the operand map and sign or zero
        extended to 64 bits. Swap and compare merged into the beat, the
        compare being a byte-wise equality over the half window. NewData
        poison formed
2       64-bit sum by a parallel prefix, magnitude compare in 8-bit blocks,
        operation select
3       Result bytes placed through the result map and merged into the
        beat, written into a four-entry output queue
======  ===================================================================

The adder and the comparator are written out as a prefix network and a
chain of 8-bit blocks because synthesis builds a plain ``+`` or ``<`` as one
ripple chain, which took 1.8 ns for 32 bits at the slow corner. A NewData
beat enters the output queue two cycles after its InitialData beat. Without
stalls, the first read follows the accept by two cycles and the done event
follows it by eight.

Reads of InitialData are issued only against free places in the output
queue, so the pipeline never stalls. A steady stream of requests is
accepted at one every four cycles (a start cycle and three reads), which is
about eight times the 3% atomic share of the mixed trace at one request per
cycle, and two requests may have reads outstanding. The
clock enable is high while a request is offered or any request register,
stage, read or queue entry is busy.

Synthesized alone at the slow corner, with the port delays of the top-level
constraints, kh_amo meets the 2.78 ns clock with a worst slack of 800 ps in
11,605 cells, 2,466 of them flops (``make synth CFG=full SYN_TOP=kh_amo
SYN_FILES="rtl/kh_pkg.sv rtl/kh_fifo.sv rtl/kh_clkgate.sv rtl/kh_amo_alu.sv
rtl/kh_amo.sv" SYN_OUT=build/syn/amo``). The worst path runs from
``i_wr_ready`` to ``o_done_valid`` through the output queue's pop. The worst
path between two registers, at 956 ps, runs from the pending-request queue
through the TxnData window of the decode. At the reduced sizes of the layout
the worst slack is also 800 ps (``make build/pnr/amo/syn/netlist.v``).

The tracker entry of an atomic asks kh_amo once the InitialData is in its
buffer, every snoop has answered and both TxnData beats are in. A near
atomic's buffers are requested when the entry becomes active, and its
speculative read is issued only if they are granted before the lookup
result. Passed-dirty snoop data is the InitialData, and otherwise a
speculative read is decided into the InitialData buffer, or a read is issued
after the lookup. A speculative read that a snoop made unnecessary is
cancelled. A far atomic holds the same three buffers, writes passed-dirty
snoop data from the InitialData buffer, and after that write's Comp sends the
atomic with the TxnData buffer.

**kh_excl.** One monitor per RN-F port and LPID holds a valid bit and a
line address, 64 in all, in flops. The tracker sends one operation a cycle:
set a monitor (exclusive read), test a monitor and on a pass clear the other
monitors of the line (exclusive store), or clear every monitor of a line.
The operation is registered on entry, all 64 line compares and the update
are made in the next cycle, and the result is registered again, so the
compares sit between two registers and the answer returns two cycles after
the grant. The monitors of a node are cleared at the end of the first cycle
in which its ``i_connected`` bit is low, ahead of the update decided in that
cycle, so a set made then stands and a store made then fails. They are
otherwise kept whether or not the node is connected. ``o_any_valid`` lets
the tracker finish a clear at once, without an operation, while no monitor
is set, so the unit sees no traffic from a workload without exclusives. The
flag is registered from the next monitor state and the set flag of the
tracker (``i_req_set``), which the tracker decodes beside its monitor
arbiter (section 5.1) because the request payload arrives late through the
arbiter's select. ``a_req_set_decoded`` checks the set flag against the
request.

Synthesized alone at the slow corner, kh_excl meets the 2.78 ns clock with a
worst slack of 1,102 ps in 10,986 cells, 2,567 of them flops (``make synth
CFG=full SYN_TOP=kh_excl SYN_FILES="rtl/kh_pkg.sv rtl/kh_excl.sv"
SYN_OUT=build/syn/excl``). The worst path runs from the request register
through the line compares to the monitor valid bits.

Each tracker entry holds its monitor operation as state. An exclusive read
asks to set its monitor when it becomes active and goes on with its flow.
An exclusive store asks when it becomes active and waits for the answer
before its lookup, its memory write and its Comp. A failing CleanUnique
drops its lookup and completes with Comp SC, and a failing WriteNoSnp drops
its memory write and frees its buffer when its data is in. A clearing request
asks once its new value is visible: an atomic from ``o_amo_visible``, which
the entry latches, a write once its SN-F write has its Comp, and any other
flow once its snoops are answered. No entry releases with an operation
outstanding. EXOK is merged into ``resp_err`` with ``kh_worst_err`` on every
path a completion can take (direct memory transfer, decided speculative
read, line buffer, Comp), so DERR and NDERR outrank it.

**Ordered streams.** kh_pocq keeps, for each of the 64 RN-I streams, the
entry of the last ordered write allocated and whether it is still
allocated. An ordered write takes that entry as its predecessor. Ordered
writes are WriteNoSnp and WriteUnique, which only lane 0 carries, so two
writes of one stream never arrive in one cycle. The entry reads three bits
of its predecessor through a 64 to 1 select: write done (data sent and the
SN-F's Comp received), Comp sent, and released. It holds its memory write,
its Comp and its release behind them, and forgets the predecessor in the
cycle after it releases. Releases are registered before they reach the
stream state, which keeps this logic off the CompAck path. In that cycle the
freed entry reports nothing done, so the follower waits one cycle more and
never sees the entry's next occupant. Streams wait only on their own
predecessors, so independent streams proceed in parallel. An ordered
ReadNoSnp or ReadOnce from an RN-I sends ReadReceipt as its first response,
which needs no active line, and issues its memory read after it.

9 Unit interfaces
=================

Every unit is a module of its own, and units are connected by name in
``kh_hnf``. Payload types come from ``kh_pkg``. Two kinds of connection are
used between units.

* A handshake (``valid``, ``ready``) transfers in a cycle in which both are
  high. A valid is never withdrawn, and its payload is held, until it is
  accepted. A valid never depends combinationally on the ready it waits for.
* An event (``valid`` only) is taken by the receiver in the cycle it is
  valid. The receiver has no way to stall it and must be sized for the worst
  case.

Arrays of ports are packed arrays indexed by port. RN port ``n`` is node ID
``n`` (RN-F 0 to 7, RN-I 8 to 11), SN-F port ``n`` is node ID ``13 + n`` and
the home node is node ID 12. A context (``kh_ctx_t``) is a tracker entry
(``0`` to ``NUM_TRK - 1``) or a victim-buffer entry (``NUM_TRK + vb``). The
context is the DBID handed to requesters, the TxnID of every snoop, and the
key by which line buffers are found.

Every unit has ``i_clk`` and ``i_rst_n`` and drives ``o_err_valid`` and
``o_err`` (``kh_err_evt_t``) for the error log.

9.1 kh_hnf
----------

The top-level ports are listed in the interface specification. The names
below are the top's own, and ``kh_link`` carries the same names.

RN ports, each ``[NUM_RN-1:0]``:

* ``i_rn_rxlinkactivereq``, ``o_rn_rxlinkactiveack``,
  ``o_rn_txlinkactivereq``, ``i_rn_txlinkactiveack``
* ``i_rn_rxreq_flitv``, ``i_rn_rxreq_flit`` (``kh_req_flit_t``), ``o_rn_rxreq_lcrdv``
* ``i_rn_rxrsp_flitv``, ``i_rn_rxrsp_flit`` (``kh_rsp_flit_t``), ``o_rn_rxrsp_lcrdv``
* ``i_rn_rxdat_flitv``, ``i_rn_rxdat_flit`` (``kh_dat_flit_t``), ``o_rn_rxdat_lcrdv``
* ``o_rn_txrsp_flitv``, ``o_rn_txrsp_flit``, ``i_rn_txrsp_lcrdv``
* ``o_rn_txdat_flitv``, ``o_rn_txdat_flit``, ``i_rn_txdat_lcrdv``

RN-F only, each ``[NUM_RNF-1:0]``:

* ``o_rnf_txsnp_flitv``, ``o_rnf_txsnp_flit`` (``kh_snp_flit_t``), ``i_rnf_txsnp_lcrdv``
* ``i_rnf_syscoreq``, ``o_rnf_syscoack``

SN-F ports, each ``[NUM_SNF-1:0]``:

* ``o_sn_txlinkactivereq``, ``i_sn_txlinkactiveack``,
  ``i_sn_rxlinkactivereq``, ``o_sn_rxlinkactiveack``
* ``o_sn_txreq_flitv``, ``o_sn_txreq_flit``, ``i_sn_txreq_lcrdv``
* ``o_sn_txdat_flitv``, ``o_sn_txdat_flit``, ``i_sn_txdat_lcrdv``
* ``i_sn_rxrsp_flitv``, ``i_sn_rxrsp_flit``, ``o_sn_rxrsp_lcrdv``
* ``i_sn_rxdat_flitv``, ``i_sn_rxdat_flit``, ``o_sn_rxdat_lcrdv``

Control:

* APB: ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr[11:0]``,
  ``i_pwdata[31:0]``, ``i_pstrb[3:0]``, ``i_pprot[2:0]``, ``o_prdata[31:0]``,
  ``o_pready``, ``o_pslverr``
* ``o_irq``
* Q-Channel: ``i_qreqn``, ``o_qacceptn``, ``o_qdeny``, ``o_qactive``
* SF macro power: ``o_sf_macro_retain[SF_MACROS-1:0]``,
  ``o_sf_macro_off[SF_MACROS-1:0]``, the two bits of each macro's
  ``kh_macro_pwr_e`` state register in kh_pwr_way

9.2 kh_link
-----------

All link and channel ports of ``kh_hnf`` above (except SYSCOREQ, SYSCOACK),
plus the core side below.

Ingress toward the core:

* ``o_req_valid[NUM_RN]``, ``o_req_flit[NUM_RN]``, ``o_req_tag[NUM_RN]``
  (``kh_req_tag_t``, the ingress bits of section 6.1), ``i_req_ready[NUM_RN]``
  (handshake, to ``kh_admit``). The valid is the OR of the two slot valid
  bits, and the flit and its bits are held until the ready.
* ``o_rsp_valid[NUM_RN]``, ``o_rsp_flit[NUM_RN]`` (event, to ``kh_pocq``
  for CompAck and ``kh_snp`` for snoop responses)
* ``o_dat_valid[NUM_RN]``, ``o_dat_flit[NUM_RN]``, ``i_dat_ready[NUM_RN]``
  (handshake, to ``kh_dbuf``)
* ``o_sn_rsp_valid[NUM_SNF]``, ``o_sn_rsp_flit[NUM_SNF]`` (event, to ``kh_mem``)
* ``o_sn_dat_valid[NUM_SNF]``, ``o_sn_dat_flit[NUM_SNF]``,
  ``i_sn_dat_ready[NUM_SNF]`` (handshake, to ``kh_mem``)

Egress from the core, each a handshake:

* ``i_admit_rsp_valid[NUM_RN]``, ``i_admit_rsp_flit[NUM_RN]``, ``o_admit_rsp_ready[NUM_RN]``
* ``i_pocq_rsp_valid[NUM_RN]``, ``i_pocq_rsp_flit[NUM_RN]``, ``o_pocq_rsp_ready[NUM_RN]``
* ``i_mem_dat_valid[NUM_SNF]``, ``i_mem_dat_flit[NUM_SNF]`` (routed to the RN
  port given by ``tgt_id``, no ready), ``o_mem_dat_count[NUM_SNF]``
  (``kh_dmt_count_t``, beats in each RN port's FIFO of that SN-F port)
* ``i_buf_dat_valid``, ``i_buf_dat_flit``, ``o_buf_dat_ready`` (routed by ``tgt_id``)
* ``i_buf_crd_take[NUM_RN]`` (event, from a register of ``kh_dbuf``): a send
  allocation of the port took ``BEATS`` reserved DAT credits
* ``i_buf_crd_back`` (``kh_crd_back_t``, event, from a register of
  ``kh_dbuf``): per RN port, the reserved credits handed back unused, 0 to
  ``BEATS``
* ``o_buf_crd_room[NUM_RN]`` (to ``kh_pocq``, from a register): a take can
  be made for the port, under the contract of section 3.1
* ``o_fwd_pop[NUM_RN]`` (event, to ``kh_pocq``): a forwarded beat left the
  port's forward FIFO
* ``i_snp_valid[NUM_RNF]``, ``i_snp_flit[NUM_RNF]``, ``o_snp_ready[NUM_RNF]``
* ``i_sn_req_valid[NUM_SNF]``, ``i_sn_req_flit[NUM_SNF]``, ``o_sn_req_ready[NUM_SNF]``
* ``i_sn_dat_valid[NUM_SNF]``, ``i_sn_dat_flit[NUM_SNF]``, ``o_sn_dat_ready[NUM_SNF]``

Configuration:

* ``i_qos_high_min[QOS_W-1:0]``: class threshold, from the register block's
  output register

Status:

* ``o_rn_rx_run[NUM_RN]``: receive link of the port is in RUN
* ``o_links_stopped``: every link in STOP with its credits returned
* ``o_idle``: no flit held in any ingress or egress FIFO
* ``o_cg_en_ingress``, ``o_cg_en_egress``: clock enables

9.3 kh_admit
------------

* ``i_cfg`` (``kh_cfg_t``). The threshold field is not read here.
* ``i_enable``: requests are taken only while high (snoop filter initialized)
* ``i_req_valid[NUM_RN]``, ``i_req_flit[NUM_RN]``, ``i_req_tag[NUM_RN]``
  (``kh_req_tag_t``), ``o_req_ready[NUM_RN]``. The ready is asserted only
  with the valid.
* ``o_alloc_valid[2]``, ``o_alloc[2]`` (``kh_alloc_t``): event, registered,
  lane 0 and lane 1. The tracker accepts every allocation presented.
* ``i_free_cnt[TRK_W:0]``, ``i_low_cnt[TRK_W:0]``: free tracker entries and
  entries held by the low class, registered in the tracker. Neither counts
  yet the allocations presented on ``o_alloc`` in the current cycle.
* ``o_rsp_valid[NUM_RN]``, ``o_rsp_flit[NUM_RN]``, ``i_rsp_ready[NUM_RN]``:
  RetryAck, PCrdGrant and error completions
* ``o_busy``, ``o_cg_en``

9.4 kh_pocq
-----------

Allocation and counts:

* ``i_alloc_valid[2]``, ``i_alloc[2]`` (event)
* ``o_free_cnt``, ``o_low_cnt``

Snoop filter:

* ``o_sf_lkup_valid[SF_BANKS]``, ``o_sf_lkup[SF_BANKS]`` (``kh_sf_lkup_t``),
  ``i_sf_lkup_ready[SF_BANKS]``
* ``i_sf_res_valid[SF_BANKS]``, ``i_sf_res[SF_BANKS]`` (``kh_sf_res_t``, event)
* ``i_sf_victim_valid``, ``i_sf_victim`` (``kh_sf_victim_t``, event)
* ``i_sf_victim_line_copy[VICTIM_COPIES]`` (``kh_line_t``): copies of the
  victim's line, one per 16 contexts, for the CAM's line compares
  (section 7). ``VICTIM_COPIES`` is a parameter of kh_pocq and kh_sf, set to
  ``SF_VICTIM_COPIES`` in kh_hnf
* ``o_vb_busy[NUM_VB]``: back-invalidation of the victim has started, so
  the entry can no longer be taken back
* ``o_vb_used[NUM_VB]``: the entry holds a victim, running or waiting for
  its line, and is summed into ``OCC_STATUS.VB_USED``
* ``o_vb_free_valid``, ``o_vb_free`` (``[VB_W-1:0]``): event, victim entry done

Memory:

* ``o_mem_rd_valid``, ``o_mem_rd`` (``kh_mem_rd_t``), ``i_mem_rd_ready``
* ``o_mem_dec_valid``, ``o_mem_dec`` (``kh_mem_dec_t``, event)
* ``o_mem_wr_valid``, ``o_mem_wr`` (``kh_mem_wr_t``), ``i_mem_wr_ready``
* ``i_mem_rd_evt_valid[NUM_SNF]``, ``i_mem_rd_evt[NUM_SNF]``,
  ``i_mem_wr_evt_valid[NUM_SNF]``, ``i_mem_wr_evt[NUM_SNF]`` (``kh_mem_evt_t``, events)

Snoops:

* ``o_snp_req_valid``, ``o_snp_req`` (``kh_snp_req_t``), ``i_snp_req_ready``
* ``i_snp_done_valid``, ``i_snp_done`` (``kh_snp_done_t``, event)
* ``i_fwd_pop[NUM_RN]`` (event, from ``kh_link``): a forwarded beat left the
  port's forward FIFO and its reserved place is free
* ``o_snp_pending[NUM_RNF]``: nodes named by a lookup result or an arriving
  victim this cycle, or by a snoop that has not yet reached kh_snp

Line buffers:

* ``o_buf_alloc_valid``, ``o_buf_alloc`` (``kh_buf_alloc_t``),
  ``i_buf_alloc_gnt``: granted in the same cycle or not at all. ``send`` is
  set for a flow whose buffers carry data to its requester (section 5.2).
  The tracker forms the grant from its own count of buffers in use and
  reads ``i_buf_alloc_gnt`` only in assertions.
* ``i_buf_crd_room[NUM_RN]``: a take of two DAT credits can be made for the
  port, from kh_link, registered there. A send allocation of a port is
  offered only in the cycle after the flag was high, and only if no send
  allocation of that port was offered in the two cycles before.
* ``o_buf_free_valid``, ``o_buf_free_ctx`` (event): frees every buffer of the context
* ``o_buf_send_valid``, ``o_buf_send`` (``kh_buf_send_t``), ``i_buf_send_ready``
* ``i_buf_send_room[NUM_RN]``: the port's send queue has room for a whole
  line, counting the sends already accepted. A send is granted only to a
  requester whose port has room, and never while the send in the output
  register names that port. The room comes from kh_dbuf (``o_send_room``).
* ``i_amo_busy[NUM_RN]``: kh_mem's ``o_amo_busy``, which the write arbiter
  reads for far atomics that return data.
* ``i_dat_evt_valid``, ``i_dat_evt`` (``kh_dat_evt_t``, event): a beat written
* ``i_sent_evt_valid``, ``i_sent_evt`` (``kh_sent_evt_t``, event): last beat
  of a buffer read has left

Responses:

* ``o_rsp_valid[NUM_RN]``, ``o_rsp_flit[NUM_RN]``, ``i_rsp_ready[NUM_RN]``
* ``i_rsp_valid[NUM_RN]``, ``i_rsp_flit[NUM_RN]`` (event): CompAck is taken here

Status: ``o_busy``, ``o_cg_en`` (shared logic), ``o_entry_cg_en[NUM_TRK]``, ``o_entry_valid[NUM_TRK]``
(entry allocated), ``o_lkup_req[NUM_TRK]`` (lookup waiting for its bank)

9.5 kh_sf
---------

* ``i_connected[NUM_RNF]``, ``i_macro_read[SF_MACROS]``,
  ``i_macro_alloc[SF_MACROS]``, ``i_macro_pwr[SF_MACROS]``
* ``i_sweep_valid``, ``i_sweep``, ``o_sweep_ready``, ``o_sweep_done``
  (event), ``o_sweep_busy``
* ``i_lkup_valid[SF_BANKS]``, ``i_lkup[SF_BANKS]``, ``o_lkup_ready[SF_BANKS]``
* ``o_res_valid[SF_BANKS]``, ``o_res[SF_BANKS]`` (event)
* ``o_victim_valid``, ``o_victim`` (event, at most one a cycle)
* ``o_victim_line_copy[VICTIM_COPIES]``: copies of the line of
  ``o_victim``, loaded with it, one per 16 tracker contexts
* ``i_vb_busy[NUM_VB]``, ``i_vb_free_valid``, ``i_vb_free``
* ``o_ready``: initialization sweep finished
* ``o_busy``, ``o_macro_ce[SF_BANKS*SF_MACROS]`` (macro enables this cycle),
  ``o_cg_en_bank[SF_BANKS]``, ``o_cg_en_shared`` (enable of the victim
  buffer, sweep control, arbiters and registered outputs)
* ``o_occupancy``, ``o_damaged_used[SF_BANKS]``, ``o_damaged_bank[SF_BANKS]``

Each lookup carries the request fields that the snoop decision needs
(``kh_sf_carry_t``: the snoop plan, the forward target and its TxnID), and
the bank returns them unchanged in its result together with the line. The
tracker therefore decides a result's snoop from the result alone, without
selecting an entry's state by context.

The bank is instantiated as ``g_bank[b].u_bank`` and its macros as
``g_macro[m].u_ram`` inside it, so that the testbench can reach the RAM
models for error injection.

9.6 kh_snp
----------

* ``i_pending[NUM_RNF]``: snoops still in the tracker, added to ``o_outstanding``
* ``i_req_valid``, ``i_req`` (``kh_snp_req_t``), ``o_req_ready``
* ``o_snp_valid[NUM_RNF]``, ``o_snp_flit[NUM_RNF]``, ``i_snp_ready[NUM_RNF]``
* ``i_rsp_valid[NUM_RN]``, ``i_rsp_flit[NUM_RN]`` (event, snoop responses)
* ``i_dat_evt_valid``, ``i_dat_evt`` (event, snoop data beats)
* ``o_done_valid``, ``o_done`` (``kh_snp_done_t``, event)
* ``o_outstanding[NUM_RNF]``: a snoop to the node is pending in the tracker,
  queued or unanswered
* ``o_busy``, ``o_cg_en``

9.7 kh_mem
----------

* ``i_rd_valid``, ``i_rd`` (``kh_mem_rd_t``), ``o_rd_ready``
* ``i_dec_valid``, ``i_dec`` (``kh_mem_dec_t``, event)
* ``i_wr_valid``, ``i_wr`` (``kh_mem_wr_t``), ``o_wr_ready`` (from a register)
* ``o_rd_evt_valid[NUM_SNF]``, ``o_rd_evt[NUM_SNF]``,
  ``o_wr_evt_valid[NUM_SNF]``, ``o_wr_evt[NUM_SNF]`` (events)
* ``o_sn_req_valid[NUM_SNF]``, ``o_sn_req_flit[NUM_SNF]``, ``i_sn_req_ready[NUM_SNF]``
* ``i_sn_rsp_valid[NUM_SNF]``, ``i_sn_rsp_flit[NUM_SNF]`` (event)
* ``i_sn_dat_valid[NUM_SNF]``, ``i_sn_dat_flit[NUM_SNF]``, ``o_sn_dat_ready[NUM_SNF]``
* ``o_rn_dat_valid[NUM_SNF]``, ``o_rn_dat_flit[NUM_SNF]``: CompData for direct
  memory transfer, always accepted, and ``i_rn_dat_count[NUM_SNF]``
  (``kh_dmt_count_t``) from kh_link. A beat is sent only when the count of
  its RN port plus the beats already picked for it is below ``DMT_DEPTH``,
  and the first beat of a line only when its RN port has no other line half
  sent from that SN-F port.
* ``o_buf_wr_valid[NUM_SNF]``, ``o_buf_wr_flit[NUM_SNF]`` (TxnID is the
  context), ``i_buf_wr_ready[NUM_SNF]``
* ``o_buf_rd_valid[NUM_SNF]``, ``o_buf_rd[NUM_SNF]`` (``kh_buf_sn_rd_t``),
  ``i_buf_rd_ready[NUM_SNF]``
* ``i_sent_evt_valid``, ``i_sent_evt`` (``kh_sent_evt_t``, event): the last
  write data beat has left for the SN-F. A write slot is freed only after
  this event and the SN-F's Comp.
* ``o_amo_busy[NUM_RN]`` (from a register): the requester has a far atomic
  that returns data in a slot, in kh_mem's write register or on ``i_wr``,
  as of the cycle before.
* ``o_busy``, ``o_cg_en[NUM_SNF]``, ``o_cg_en_shared`` (error report)

9.8 kh_dbuf
-----------

* ``i_alloc_valid``, ``i_alloc``, ``o_alloc_gnt``
* ``i_free_valid``, ``i_free_ctx``
* ``o_crd_take[NUM_RN]``: a one-cycle pulse for the port of each grant with
  ``send``, in the cycle after the grant, from a register
* ``o_crd_back`` (``kh_crd_back_t``): per RN port, the held credits handed
  back unused, two cycles after the free, from a register
* ``i_dat_valid[NUM_RN]``, ``i_dat_flit[NUM_RN]``, ``o_dat_ready[NUM_RN]``
  (TxnID is the context)
* ``i_mem_wr_valid[NUM_SNF]``, ``i_mem_wr_flit[NUM_SNF]``, ``o_mem_wr_ready[NUM_SNF]``
* ``o_dat_evt_valid``, ``o_dat_evt``
* ``i_send_valid``, ``i_send``, ``o_send_ready``, ``o_send_room[NUM_RN]``:
  room for one more line in the port's send queue, counting the send in
  the register
* ``o_rn_dat_valid[NUM_RN]``, ``o_rn_dat_flit[NUM_RN]``: beats for each RN
  port's line-buffer egress FIFO, always accepted, and ``i_rn_dat_count``
  (``kh_dmt_count_t``) from kh_link. A beat is read only when the count of
  its port plus the beat in flight is below ``DMT_DEPTH``.
* ``i_sn_rd_valid[NUM_SNF]``, ``i_sn_rd[NUM_SNF]``, ``o_sn_rd_ready[NUM_SNF]``
* ``o_sn_dat_valid[NUM_SNF]``, ``o_sn_dat_flit[NUM_SNF]``, ``i_sn_dat_ready[NUM_SNF]``
* ``o_sent_evt_valid``, ``o_sent_evt``
* ``o_busy``, ``o_cg_en[NUM_DBUF]``, ``o_cg_en_shared``

9.9 Wrappers
------------

* ``kh_ram_sp #(WIDTH, DEPTH)``: ``i_rst_n``, ``i_clk_en[BLOCKS]``,
  ``i_ce``, ``i_we``, ``i_addr``, ``i_wdata``, ``o_rdata`` (one cycle),
  ``i_retain``, ``i_off``. Flops up to 4,096 bits, a macro above. A block
  is 64 rows for an array of up to 64 rows and 256 rows otherwise, and has
  a clock gate of its own, opened by its bit of ``i_clk_en`` while the
  array is neither retained nor off. The simulation model corrupts its
  contents while off, and marks every row lost until it is written again,
  so that the macro build, whose macro models keep their contents, reads an
  off array as X too. It provides ``inject_flip(row, bit)`` and
  ``inject_stuck(row, bit, value, enable)`` tasks for error injection.
* ``kh_ram_1r1w #(WIDTH, DEPTH)``: ``i_rst_n``, ``i_rclk_en[BLOCKS]``,
  ``i_re``, ``i_raddr``, ``o_rdata`` (one cycle), ``i_wclk_en[BLOCKS]``,
  ``i_we``, ``i_waddr``, ``i_wdata``. A block is 64 rows, with a read gate
  and a write gate.
* The clock enables of both wrappers must be high in every cycle in which
  the block is accessed, which the wrappers assert, and may be high in
  others. A read whose gate was closed returns X in simulation.
* ``kh_clkgate``: ``i_clk``, ``i_rst_n``, ``i_en``, ``i_test_en``, ``o_gclk``.
  The gate is open while ``i_rst_n`` is low, whatever ``i_en`` holds.
* ``kh_sync``: ``i_clk``, ``i_rst_n``, ``i_d``, ``o_q`` two edges after
  ``i_d``. Two plain flops of the kit, as ASAP7 has no synchronizer cell.
  The second stage takes the first one's inverted output directly and holds
  its complement, and it has no reset, so no cell lies between the stages.
  A reset flop masks ``o_q`` in the first cycle after reset. Synthesis and
  layout keep the pair as described in sections 13 and 13.4.

9.10 Ports added with the remaining units
-----------------------------------------

The units below are connected through the ports listed here. Ports that
an existing unit gains are listed under that unit. Every payload type is in
``kh_pkg``.

**Line buffer selectors.** A context owns up to three buffers, named by
``kh_buf_sel_e``. Every flow but an atomic owns one buffer, selector 0. A
context with three buffers takes requester write data (``DAT_NCB_WR_DATA``)
into ``BUF_SEL_TXN``, snoop and memory data into ``BUF_SEL_INITIAL``, and
NewData from kh_amo into ``BUF_SEL_NEW``. ``kh_buf_send_t``,
``kh_buf_sn_rd_t`` and ``kh_mem_wr_t`` name the buffer they read.

**kh_amo** (atomic ALU):

* ``i_req_valid``, ``i_req`` (``kh_amo_req_t``), ``o_req_ready``: from
  kh_pocq once InitialData and TxnData are complete
* ``o_rd_valid``, ``o_rd`` (``kh_buf_ref_t``), ``i_rd_ready``: beat reads
  from kh_dbuf
* ``i_rd_data_valid``, ``i_rd_data`` (``kh_buf_beat_t``, event): read data,
  in request order
* ``o_wr_valid``, ``o_wr`` (``kh_buf_ref_t``), ``o_wr_data``
  (``kh_buf_beat_t``), ``i_wr_ready``: NewData beats into kh_dbuf, written
  with every byte enabled
* ``o_done_valid``, ``o_done_ctx`` (event): both NewData beats written
* ``o_busy``, ``o_cg_en``

kh_dbuf gains the matching ports ``i_amo_rd_valid``, ``i_amo_rd``,
``o_amo_rd_ready``, ``o_amo_rd_data_valid``, ``o_amo_rd_data``,
``i_amo_wr_valid``, ``i_amo_wr``, ``i_amo_wr_data`` and ``o_amo_wr_ready``.
Read data is valid exactly one cycle after the read is accepted. A read
waits while a beat of its context is in the merge stage. NewData takes a
turn at the write ingress like any other source. kh_pocq gains
``o_amo_req_*``, ``i_amo_done_*`` and ``o_amo_visible[NUM_TRK]``, which is
high for an entry in the cycle in which the SN-F's answer to its NewData
write, or to its far atomic, arrives. That is the cycle in which the line's
new value becomes visible, and the entry asks kh_excl to clear the
monitors of the line from then on.
kh_admit sets ``kh_alloc_t.far_exec`` from ``kh_amo_is_far`` and the atomic
region fields of ``kh_cfg_t``. A far atomic reaches kh_mem as a
``kh_mem_wr_t`` with ``atomic`` set, carrying the request fields and the
requester's port and TxnID. kh_mem sends the SN-F's CompData to the
requester as CompData I and reports ``MEM_EVT_AMO_DATA`` on its read event
bus, and reports the SN-F's Comp of a far AtomicStore as ``MEM_EVT_WR_COMP``
on its write event bus.

**kh_excl** (exclusive monitors):

* ``i_req_valid``, ``i_req`` (``kh_excl_req_t``, event): one operation a
  cycle from kh_pocq, with the context, ``kh_excl_op_e``, the monitor index
  ``{port, lp_id}`` and the line
* ``i_req_set``: the operation is ``EXCL_SET``, decoded by kh_pocq beside
  its arbiter, for ``o_any_valid``
* ``o_done_valid``, ``o_done`` (``kh_excl_done_t``, event): two cycles after
  the request, with the context and, for ``EXCL_STORE``, whether it passed
* ``i_connected[NUM_RNF]``: from kh_pwr, the monitors of a node are
  cleared when its bit falls
* ``o_any_valid``: some monitor is set or a set is in flight

kh_pocq gains ``o_excl_req_valid``, ``o_excl_req``, ``o_excl_set`` (from
kh_pocq_issue), ``i_excl_done_valid``, ``i_excl_done`` and ``i_excl_any``.
Its entries request operations through a round-robin arbiter of their own,
and a clear while ``i_excl_any`` is low completes in the cycle it is asked
for.

**kh_pwr** (power manager):

* ``i_cfg`` (``kh_cfg_t``): way control, thresholds and off select
* ``i_syscoreq[NUM_RNF]``, ``o_syscoack[NUM_RNF]``
* ``o_connected[NUM_RNF]``: nodes whose presence bits count and which are
  snooped, to kh_sf, kh_snp and kh_pocq
* ``i_snp_outstanding[NUM_RNF]``: from kh_snp
* ``o_sweep_valid``, ``o_sweep`` (``kh_sweep_req_t``), ``i_sweep_ready``,
  ``i_sweep_done`` (event): background sweeps in kh_sf
* ``o_macro_alloc[SF_MACROS]``: macros that new entries may be allocated in
* ``o_macro_read[SF_MACROS]``: macros read by lookups
* ``o_macro_pwr[SF_MACROS]`` (``kh_macro_pwr_e``): power state of the
  macros, the same in every bank
* ``i_sf_occupancy``, ``i_sf_ready``: from kh_sf
* ``i_qreqn`` (asynchronous, synchronized inside), ``o_qacceptn``,
  ``o_qdeny``, ``o_qactive``
* ``o_quiesce``: to kh_link, lower the transmit link requests and
  acknowledge no receive link activation
* ``i_rn_rx_link``, ``i_sn_rx_link``, ``i_rn_tx_link``, ``i_sn_tx_link``
  (``kh_link_state_e`` per port): from kh_link
* ``i_busy_*``: busy of kh_pocq (tracker and victim buffer), kh_snp,
  kh_mem and kh_sf sweeps, and the activity inputs named by the
  interface specification for ``o_qactive``
* ``o_way_change`` (event), ``o_ways``, ``o_way_busy``, ``o_disconnecting``,
  ``o_qstate``: status and counters

kh_sf gains ``i_macro_alloc``, ``i_macro_read``, ``i_macro_pwr``, the sweep
ports and ``o_occupancy``, ``o_damaged_used``, ``o_damaged_bank`` and
``o_sweep_busy``. kh_link gains ``i_quiesce`` and the link state outputs.

**kh_regs** (register block):

* APB: ``i_psel``, ``i_penable``, ``i_pwrite``, ``i_paddr``, ``i_pwdata``,
  ``i_pstrb``, ``i_pprot``, ``o_prdata``, ``o_pready``, ``o_pslverr``
* ``o_cfg`` (``kh_cfg_t``): configuration fields, to every unit that
  reads one
* ``i_status`` (``kh_status_t``): status fields, assembled in kh_hnf
* ``i_err_valid[NUM_ERR_SRC]``, ``i_err[NUM_ERR_SRC]`` (events)
* Counter events, each a vector of bits that are added every cycle:
  ``i_evt_req[2]`` (allocations), ``i_evt_retry[NUM_RN]`` (RetryAck sent),
  ``i_evt_snp[NUM_RNF]`` (snoop flit sent), ``i_evt_sf_ce[SF_BANKS*SF_MACROS]``,
  ``i_evt_way_change``, ``i_evt_cg_trk[NUM_TRK]``, ``i_evt_cg_buf[NUM_DBUF]``,
  ``i_evt_cg_pipe[NUM_PIPE_CG]``
* ``i_evt_sn_err``: an SN-F response or data flit with an error, from the
  SN-F input ports, for ``IRQ_STATUS.SN_RESP_ERR``
* ``o_irq``
* ``o_cg_en``: enable of the error log and the event counters

kh_dbuf gains ``o_used``, the number of line buffers allocated, for
``OCC_STATUS``.

10 Power
========

kh_pwr holds three controllers that share one sweep port into kh_sf, a
node clean-up going first. Its outputs are registered, but for
``o_qactive`` while the node is stopping or quiesced, and every input that
it reads from a port other than ``i_qreqn`` is synchronous.

**Connect and disconnect** (kh_pwr_coh). Each RN-F has a state of its own,
listed below. Nodes leaving ON are gathered into one pending set, and a
``SWEEP_NODES`` over the read macros is asked for whenever the set is not
empty and no sweep runs. The sweep's start also clears the nodes' bits in
the victims held by kh_sf, so a take-back after a reconnect brings none of
them back. A node is cleared once the sweep that took it has finished, and
only then may it connect again. Every snoop target was counted by a lookup
or victim while its node was connected, and kh_snp sends every target it is
given. Its ``o_outstanding[n]`` covers the snoops that the tracker still
holds (a lookup result or victim of this cycle included), the queue and the
unanswered snoops, and is read from the first cycle in DRAIN, when no lookup counts the
node any more. A lookup decided in the last cycle of ON is therefore
snooped and answered before SYSCOACK falls.

=========  ==========  ============  ==========================================
State      SYSCOACK    Connected     Leaves when
=========  ==========  ============  ==========================================
OFF        low         no            SYSCOREQ high, SF ready, no clean-up of
                                     the node pending or running
ON         high        yes           SYSCOREQ low
DRAIN      high        no            No snoop to the node queued or unanswered
=========  ==========  ============  ==========================================

An RN-F that sees SYSCOACK fall while its SYSCOREQ is high, as after a
home-node reset, invalidates its cache and lowers SYSCOREQ before it
connects again, so the cleared filter still covers every copy.

**Way control** (kh_pwr_way). The way count steps from 16 to 8 to 4 ways and
back, forced by register or driven by the SF occupancy against register
thresholds with hysteresis. A shrink drops the leaving macros from the
allocation mask, asks for ``SWEEP_EVICT`` on them, drops them from the read
mask when the sweep is done and parks them one cycle later, so that no read
issued with the old mask meets a parked macro. A grow powers the macros on,
waits ``SF_MACRO_WAKE`` cycles for the chip's power switches and retention
exit, asks for ``SWEEP_CLEAR`` on those that have been off since they were
last cleared, and then opens them to reads and allocation together. The
two bits of each macro's power state leave kh_hnf as
``o_sf_macro_retain`` and ``o_sf_macro_off``. A flag per
macro records whether it has been off. The steps are listed below.

==============  ==============================================================
State           Action
==============  ==============================================================
INIT            Way count taken from the register until the SF is ready, then
                the unused macros are parked
IDLE            A parked macro follows ``OFF_SELECT``. A step starts when the
                target differs from the current count.
SHRINK_REQ/RUN  Allocation stopped, evict sweep asked for and running
SHRINK_OFF      Reads stopped, macros parked next, way-change event
GROW_REQ/RUN    Macros on, wake time counted, then clear sweep asked for
                and running when needed
GROW_EN         Reads and allocation opened, way-change event
==============  ==============================================================

**Q-Channel** (kh_pwr_q). The request is synchronized inverted, so the
synchronizer's reset value is the running state. On a request with every
unit idle and every receive link in STOP, ``o_quiesce`` is raised. kh_link
then lowers every transmit link request through the transmit state machines
and holds off any receive activation, and ``o_qacceptn`` falls once every
transmit link is in STOP. A request that meets a busy unit or a receive
link not in STOP is denied. ``o_qactive`` is the register of busy and
the wake inputs, ORed while ``o_quiesce`` is high with the wake inputs
themselves, so that a node whose clock the controller has stopped can ask
for it back. The SYSCOREQ wake term of a node is its SYSCOREQ differing
from its SYSCOACK.

**Clock enables.** Every unit derives one enable per tracker entry, per line
buffer and per pipeline (admission, each SF bank, kh_snp, each kh_mem port,
kh_amo, link ingress, link egress, the tracker's shared logic). Each is low within 32 cycles of the last
completion, defined as the last message of any transaction at any port (a
Comp, CompData beat or RetryAck sent, a CompAck received, an SN-F Comp
received for a write) or the end of a sweep.

**Clock gates.** Each unit places its own ``kh_clkgate`` cells and connects
its enable and ``i_rst_n`` to them. The wrapper ORs the enable with
``!i_rst_n``, so the synchronous reset reaches the gated registers. The test
enable is tied low. The synthesis build maps the wrapper to the PDK's
integrated clock-gate cell (``ICGx1``), through which the clock is
propagated, so the gated registers and the enable's setup at the cell are
both timed. The enable's setup also carries the margin for the gate's early
clock given in section 13. The gates and the registers behind them are
listed below.

=====================  ==================  ===========================================
Gate                   Enable              Registers behind the gate
=====================  ==================  ===========================================
Tracker entry (64)     entry enable        The entry's whole state
Tracker shared logic   shared enable       CAM lines and wait lists, free list and
                                           counts, ordered streams, request
                                           arbiters and output registers, direct
                                           snoop register and the copies of its
                                           buffer flag, forward room, buffer
                                           count, credit room flags, first
                                           waiter and the copies of its flag,
                                           error arbiter, replay tick and
                                           victim free (one gate in each module,
                                           all on the one enable)
Victim context (16)    context enable      The context's whole state
Line buffer (32)       buffer enable       Byte levels and poison of its two rows
Line-buffer shared     shared enable       Buffer map, held credits, write
                                           arbiter, merge and write stages, atomic
                                           read stage, send and write queues, read
                                           arbiter and stage, sent events
Admission              admission enable    Credit counters, claim bases,
                                           low-class token state, arbiters,
                                           response FIFOs, valid and error
                                           outputs to the tracker
Admission lane (2)     usable head         The lane's allocation output
SF bank (4)            bank enable         Initialization and sweep sequencers,
                                           lookup queue, L2 and L3 stages with
                                           the sweep row selects, bypass,
                                           pseudo-LRU writes, damaged sets, result,
                                           error report, occupancy
kh_snp                 snoop enable        Target queues, arbiters, group state,
                                           outcomes, completions, stray responses
kh_mem requests        request enable      Read, decision and write registers, their
                                           valid bits and the write ready
kh_mem port (2)        port enable         Request queue, slots and payloads, drain
                                           and parked-beat state, output, events,
                                           errors
kh_mem room (2)        room enable         Registered room and starve count of
                                           each RN port in the port's drain
kh_mem error report    report enable       Error arbiter of the two ports
kh_amo, ALU            atomic enable       Request registers and queues, issue and
                                           credits, the ALU decode and stages (one
                                           gate in each module, both on the one
                                           enable)
kh_amo intake          accepted request    The accepted request
Receive channel (40)   channel enable      Credits of one receive channel, and
                                           the slots of a REQ channel, the
                                           stage of an RSP channel or the
                                           pointers and count of a DAT
                                           channel. The gate of a port's RSP
                                           channel also clocks its receive link
                                           state machine.
DAT buffer entry (44)  entry write         One flit of an RN or SN-F DAT
                                           receive buffer
Link ingress           ingress enable      Error collector with the copies of its
                                           held flags, forward slots
Transmit link (14)     transmit enable     The port's transmit link request,
                                           credits and channel state, its
                                           response arbiter and, for an RN
                                           port, its reserved credits and room
                                           flags and its output arbiter in the
                                           data merge
Data merge FIFO (48)   push or pop         One egress FIFO of an RN port (line
                                           buffer, read data of either SN-F
                                           port, forwarded data), and the
                                           forward FIFO's arbiter
kh_excl                monitor enable      Request and result stages, connected
                                           set, monitor valid bits and lines
kh_excl request        request valid       The request
SF shared logic        SF shared enable    Victim buffer, sweep start and finish,
                                           victim and error arbiters, victim with
                                           the copies of its line, error and
                                           occupancy outputs, occupancy change
                                           flag
Register block         register enable     Error log sums, first error and counts,
                                           activity flags, event sum stages, event
                                           counters but ``CNT_CYCLES`` and
                                           ``CNT_CG_PIPE``
Register APB           APB enable          APB state, configuration and its clamped
                                           copies, ``CNT_CTRL``, interrupt status,
                                           enable and output, way-change and SN-F
                                           error samples, registered write decodes
Register status        status change       Status sample
Event sample (8)       event or sample     The sample of one counter event input
Register count         count enable        ``CNT_CYCLES``, ``CNT_CG_PIPE`` and its
                                           sum stages, registered counting enable
                                           and clear
Error valid            error or valid      Sampled error valids
Error payload (7)      error valid         One error source's sampled event
SF macro block (32)    block enable        One block of 256 rows of an SF macro, its
                                           array and read outputs. The reduced
                                           build has 16 gates, one per macro.
Line-buffer RAM read   read enable         Read port of the line-buffer data RAM
Line-buffer RAM write  RAM write           Write port of the line-buffer data RAM
Parking RAM read (2)   beat parked         Read port of a memory port's parking RAM
Parking RAM write (2)  beat delivered      Write port of a memory port's parking RAM
Line-buffer send       send enable         Send register and send room
=====================  ==================  ===========================================

The enables of the RAM gates are listed below. The chip enable of an SF
macro waits for the L2 error check and the read of the line-buffer RAM for
the merge decision and the read grant, both too late for the gate's lead of
section 13. Each of these enables is therefore the OR of every access that
registers or a neighbour's valid allow in the cycle, so the gate also opens
in some cycles without an access. The wrappers AND the SF enables with the
macro's power state, so a macro in retention or off gets no clock.

=====================  ======================================================
Gate                   Enable
=====================  ======================================================
SF macro block         Initialization of the bank, the L3 write of the macro,
                       a sweep read of the macro (any sweep but
                       ``SWEEP_CLEAR``), or a lookup in the bank queue while
                       the macro is open to reads, each for the block that
                       its row falls in
Line-buffer RAM read   A beat in the merge stage, an atomic read request, or
                       a send or memory write command queued for a read
Line-buffer RAM write  The write of the write stage (exact)
Parking RAM read       A beat parked in any slot
Parking RAM write      A beat delivered from the SN-F, parked or cut through
Line-buffer send       A send from the tracker, the registered send, or a
                       send queued in any port's send queue
=====================  ======================================================

Some registers stay on the free-running clock because no single enable
covers them, or because they decide when a gate opens. kh_pwr's state
machines and the Q-Channel synchronizer are of the second kind. No register
of the tracker, the line buffers, the SF victim buffer, kh_mem, kh_link,
kh_admit, kh_excl or kh_regs stays on the free-running clock. Every RAM
macro takes its clock from the gates above, and the flop arrays of the
default simulation build have the same gates. The SF macros of the full
build are split in depth into two blocks, and the register that selects
the read block stays on the free clock, because a read of either block
loads it. The exclusive monitor's
enable is bit 11 of ``cg_en_pipe``, the tracker's shared enable bit 12, the
line-buffer shared enable bit 13, the SF shared enable bit 14, the register
enable bit 15 and the memory error report enable bit 16. The memory request
and room enables have no bit of their own. The request enable is low once
the request registers are empty and nothing arrives, and a room enable once
its port enable is low and every requester FIFO of the port has room.

The clock gates and the registers that have the clock port itself on
their clock pin are counted per unit by ``make area`` from the clock
connections of the netlist, as listed below for both builds of this
release. The snoop filter's are the read-block registers of its 16 macros
in the full build. The power manager's are its state machines, the wake
counter of a grow and the Q-Channel synchronizer with its reset mask.

=========  ============  ================  ===============  ==================
Unit       Gates, full   Free bits, full   Gates, reduced   Free bits, reduced
=========  ============  ================  ===============  ==================
kh_link    147           0                 147              0
kh_admit   3             0                 3                0
kh_pocq    87            0                 39               0
kh_sf      37            16                21               0
kh_snp     1             0                 1                0
kh_mem     10            0                 10               0
kh_dbuf    36            0                 36               0
kh_amo     3             0                 3                0
kh_excl    2             0                 2                0
kh_pwr     0             82                0                82
kh_regs    20            0                 20               0
Total      346           98                282              82
=========  ============  ================  ===============  ==================

The full build has 118,576 registers and the reduced build 100,661, so
fewer than 0.1% of them run on the free clock. Release 1.2 had 90 and 74
free bits, before the wake counter and the synchronizer's mask were added.

The link ingress enable, bit 9 of ``cg_en_pipe``, is the OR of the enables
of every receive channel and the error collector's busy flag. A channel's
enable is high while a flit or a credit moves on it or its slots hold a
flit, and the enable of an RSP channel also while its link changes state.
An RN-F port's share of the ingress enable also covers a forwarding snoop
waiting at its SNP egress, because the forward slots record it. The enable
of a DAT buffer entry is the write of that entry, a flit valid at the port
with a credit out and the entry's write pointer bit, so it is a subset of
its channel's enable and the ingress enable covers it.

The link egress enable, bit 10 of ``cg_en_pipe``, gates no register
itself. It is the OR of the enables of the fourteen transmit link gates and
the 48 data merge FIFO gates, so it is high whenever any of them is open. A
port's transmit enable is high while its link changes state, a credit
arrives or is returned, a response or snoop waits, and, for an RN port,
while the data merge offers the port a beat or the reservation of its DAT
channel is busy (section 3.1). A data merge FIFO's enable is
its own push or pop. It is formed from the valid and target of the arriving
beat and the port's output grant, which start at kh_mem's output register,
kh_dbuf's send register and the DAT receive buffers, and pass through a few
gates.

The link registers behind each kind of gate are listed below, counted from
the clock connections of the netlists of ``make synth`` (full build) and
``make synth CFG=reduced``. The two differ only where a narrower tracker
index leaves flit bits constant. No register of kh_link is on the
free-running clock.

==============================  =====  =========  =========
Gate                            Gates  Full       Reduced
==============================  =====  =========  =========
Data merge FIFO, forwarded      12     15,972     15,972
RN DAT buffer entry             36     11,604     11,604
Data merge FIFO, line buffer    12     7,656      7,608
Data merge FIFO, SN-F port 0    12     6,864      6,816
Data merge FIFO, SN-F port 1    12     6,864      6,816
RN REQ receive channel          12     2,964      2,964
Link ingress                    1      2,956      2,860
SN-F DAT buffer entry           8      2,192      2,192
Transmit link, RN port          12     276        276
RN RSP receive channel          12     252        252
RN DAT receive channel          12     132        132
SN-F RSP receive channel        2      58         58
SN-F DAT receive channel        2      30         30
Transmit link, SN-F port        2      26         26
Total                           147    57,846     57,606
==============================  =====  =========  =========

The monitor enable of kh_excl is taken from registers alone: a request in
its stages and a change of the connected set, which covers the cycle in
which a leaving node's monitors are cleared.


The tracker's shared enable is high while any context is valid, an
allocation or a victim arrives, a CompAck or a forwarded beat is seen, or
one of its own output, direct-snoop, error or release registers is set. A
released context keeps its credit room flag, which no request reads, so the
flags change only while the enable is high. The first waiter changes only
while an allocation is offered or a waiter is set, both of which name a
valid context, and the ports offered in the last cycle (``port_asked_r``)
keep the enable high through the busy output of kh_pocq_direct. Each of these is a register or
an incoming valid, so the enable passes through a few gates only.

**Tracker entry enables.** An entry's enable is formed from the entry's
own registers and from inputs that leave a register with no logic shared
across entries in between. It holds the requests that the entry raises to
the tracker's arbiters, never their grants, the events that the entry waits
for, the allocation and the registered wake and release signals. No grant,
arbiter, shared count or CAM compare reaches it. The terms are listed
below. A request term is the entry's own request output, or a superset of
it where the request also reads another entry's state.

========================  ==============================  =====================================
Term                      Source registers                Next-state change covered
========================  ==============================  =====================================
Allocation                Admission output valid, free    Whole state loaded
                          list's first and last free
                          entry (compare with the index)
``o_release``             Entry state, CAM active bit,    State cleared, ``ack_wait`` cleared
                          CompAck as below                by the releasing CompAck
CompAck                   Receive RSP register of each    ``ack_wait`` cleared
                          RN port, TxnID compared with
                          the index, ``ack_wait``
``o_lkup_req``            Entry state, CAM active bit     Lookup grant
Lookup result             SF bank result registers,       Lookup result fields, replay, first
                          context compared                snoop, buffer, decision, read state
``replay_wait`` and wake  Entry state, wake register      Replay returns to ``lkup_todo``
                          of kh_pocq
``o_rd_req``              Entry state, CAM active bit     Read grant
``o_dec_req``             Entry state                     Decision grant
Write asked               Entry state                     Write grant, far atomic forward
``o_snp_pend``            Entry state                     Snoop grant of the engine or the
                                                          direct path, forward choice
``o_buf_req``             Entry state, CAM active bit     Buffer grant of the engine or the
                                                          direct path, atomic read-ahead
``o_free_req``            Entry state                     Free grant
``o_send_req``            Entry state                     Send grant
Response asked            Entry state, CAM active bit     Response grant (ReadReceipt,
                                                          DBIDResp, Comp)
``o_err_req``             Entry state                     Error report grant
``o_amo_req``             Entry state                     Atomic request grant
``amo_wait``              Entry state                     Atomic done, NewData write set up
``o_excl_req``            Entry state, CAM active bit     Monitor grant and clear skip
``excl_wait``             Entry state                     Monitor result, failed store
Memory read event         Memory port event register,     Read done or dropped, InitialData,
                          or its pick of a dropped slot   far atomic data, visibility mark
Memory write event        Memory port event register      SN-F Comp, write error, visibility
Snoop outcome             kh_snp done register            Snoop outcome and its next steps
Data event                Line-buffer write register      Beats received, CopyBack write
Sent event                Line-buffer sent register and   Send or SN-F write data gone
                          its pick of a pending event
Predecessor released      Ordering unit's release         ``ord_pred_valid`` cleared
                          register, picked by the
                          entry's own ``ord_pred``
========================  ==============================  =====================================

Two requests also read the predecessor of an RN-I ordered stream, whose
done flags are formed from another entry's state. Their terms leave that
condition out. Write asked is ``o_wr_req`` without the wait for the
predecessor's SN-F Comp, and Response asked is ``o_rsp_req`` without the
wait for the predecessor's Comp. The atomic done and the monitor result are
taken from the entry's wait flags instead of the event, because the atomic
done is a handshake with the memory requester's ready and the monitor
answers two cycles after its grant. The forward choice arrives in the cycle
of the direct snoop, while ``snp_todo`` is set, so it needs no term of its
own.

The replay wake is a register of kh_pocq, loaded with the free of a victim
or the last step of the replay tick of the cycle before. It has the value
of the former combinational wake in every cycle, so replays start when they
did.

A grant with the gate closed is a design error, and assertions catch it
rather than the enable opening late. Each entry asserts that every grant
and awaited event finds its enable high (``a_cg_gnt_open``), and that every
grant finds its own request term set. The cases that this relies on are
listed below.

=============================  ==================================================
Case                           Why the request term is set
=============================  ==================================================
Grant held for a ready         The lookup, read, snoop, response, atomic and
                               error arbiters hold a grant that the port does
                               not accept. ``a_held_request_kept`` keeps the
                               request, and the request terms above never read
                               the predecessor flags that could drop it.
Direct snoop grant             The registered snoop is granted in the cycle after
                               the result, while ``buf_todo`` still masks
                               ``o_snp_req``. The result set ``snp_todo``, so
                               ``o_snp_pend`` is high (``a_snoop_granted_once``).
Direct buffer grant            The result set ``buf_todo`` and the entry is
                               active, so ``o_buf_req`` is high
                               (``a_buffer_granted_once``).
Forward choice                 Set with the direct snoop from the same result,
                               so ``o_snp_pend`` is high (``a_fwd_take_pending``).
Clear skip                     Formed from the entry's own monitor request.
Atomic done, monitor result    Awaited with ``amo_wait`` or ``excl_wait`` set
                               (``a_amo_done_expected``, ``a_excl_done_expected``).
=============================  ==================================================

The hold assertion of the entry (``a_cg_hold_state``) stays, and the state is
still written only while the gate is open. The price is that the clock now
runs in cycles in which the entry asks and is not granted: a lookup behind
other entries of its bank, a read or write behind a full memory queue, a
response behind a port without credit, a buffer request while the line
buffers are full, a snoop that waits for its buffer, and a write or Comp of
an ordered stream that waits for its predecessor. ``CNT_CG_TRK`` counts
these cycles with the others.

A victim context follows the same rule. Its terms are the victim load and
the take-back of the SF results, ``o_release_req`` for the release grant,
its snoop, buffer, write, free and error requests, and its snoop outcome,
sent and write events.

A gate enable is formed from flops or from the valids of a neighbour's queue
or register. The line buffers' send register and send room have a gate of
their own, because the tracker's send valid is a register. Its enable covers
the arriving send, the registered send, which must clear, and any queued
send, whose pop changes the room. The line-buffer shared enable also takes
``i_alloc_valid`` and ``i_free_valid`` directly, because the grant and the
free act in the cycle of the request, and the buffer map loads the owner,
place and port of every request, granted or not. The memory error report
enable is the OR of the four held reports, a subset of the port enables.

The line-buffer shared enable covers every cycle in which a held-credit
register can change. The grant enters through ``i_alloc_valid``. The take
pulse ends, and the owed count of a send loads, while ``alloc_mask_r`` is
set, which every grant sets. A beat pays its credit while the read side's
enable is high, because that enable holds the read stage's valid. The
registered free and the end of the hand-back enter through ``free_valid_r``
and ``back_valid_r``, the only term added for the credits. ``o_busy`` also
holds ``back_valid_r``, so the unit reports busy until the last hand-back
has left.

The memory request enable is the OR of the three arriving valids
(``i_rd_valid``, ``i_dec_valid``, ``i_wr_valid``) and the three held valids
of the request registers. The held valids keep the gate open in the cycle in
which a request leaves, so its valid bit is cleared, and while a read waits
for a slot, so a decision that overtakes it is applied to the waiting read.
The write ready falls only for a write that is held or arriving, and is low
only while the write register is full, so the write valids cover it. The decision and write valids leave tracker
registers, and the read valid is the OR of the entries' read requests.

The room enable of a port is the port enable ORed with any room bit being
low. While the port enable is low, no beat is in the drain or output stage
and none is pushed, so the FIFO counts can only fall, and a room bit that is
high stays high. A room bit that is low is updated as its FIFO drains, with
the port gate shut.

The SF shared enable is the OR of flops and a few gates: a sweep request,
a running or finishing sweep, a lookup or sweep step in the L2 stage of any
bank (the only source of victims and take-backs), a victim-buffer release
from the tracker, a victim-buffer update still to be folded in, a bank
error report, a victim or error output to drop, and a bank occupancy change
in this cycle or the one before. The change of this cycle loads the
occupancy change flag, and the flag loads the occupancy output. Held
victims keep the enable low, since they do not change.

The register enable is the OR of the sampled error and counter events of
the cycle, the registered activity of the two cycles after them, which
covers the sum stages, and the access phase of a write to ``ERR_FIRST``,
``CNT_CTRL`` or ``ERR_COUNT``. The write is decoded into a flop from the
address in the setup phase, or in an access phase that waits for
``o_pready``. Reads and other writes leave the gate closed, so
``CNT_CG_PIPE``, which counts the enable, does not move while it is read.
The other gates of the register block are not reported in ``cg_en_pipe``.

The APB enable is high while ``i_psel`` is high and in the cycle after it,
in which the read data returns to zero. It is also high in the first cycle
after reset, which raises ``o_pready``, while a way change or an SN-F
response error arrives, and while an interrupt cause is set. ``o_irq`` is
registered from the next values of ``IRQ_STATUS`` and ``IRQ_ENABLE``, so it
changes in the same cycle as they do and never waits for a later access to
open the gate. The status gate opens whenever the status inputs differ from
their sample, because a read returns the status of the cycle before its
setup phase, which no APB signal announces.

Each counter event input is sampled behind a gate of its own, opened by an
arriving event or by a sample that is still set, so that the sample clears
in the cycle after its event. The error valids are sampled in the same way
behind one gate. Each error source's payload is loaded through a gate opened
by its own valid and is read only where its sampled valid is set, so it
needs no reset.

``CNT_CYCLES`` and ``CNT_CG_PIPE`` are behind the count gate, because
``CNT_CYCLES`` changes in every counting cycle and ``CNT_CG_PIPE`` counts the
register enable, which it would hold high if that enable clocked it. The
count enable is high while counting is enabled and in the cycle after it
stops, while the ``CNT_CG_PIPE`` sum stages hold events, in the access phase
of a write to ``CNT_CTRL`` and in the cycle after a clear. A clear written
while counting is stopped therefore reaches both counters, and the events of
the last cycles before a stop are still added. The count gate is open in
every cycle in which counting is enabled, as it is after reset.

The APB, status, sample and error gates close once the APB and every event
input are idle, and the count gate once counting has stopped and its sum
stages have drained. The register unit testbench checks both after single
events (``make test-regs``).

Each gated module ends with assertions labelled ``a_cg_hold_*`` that check,
on the free-running clock, that no gated register would change while its
enable is low. Registers written in ``_nxt``/``_r`` form compare the two, and
stage and payload registers check their load condition, which is stricter.
``dv/mutants/gating.tsv`` lists, as deliberate test bugs, one fault per
gated unit that drops a term of its enable, and ``make mutants`` checks that
each fails its test through the named hold assertion. The rows show that
the assertions can fail; they were chosen by hand and do not cover every
term of every enable.

A few enables gained terms when the gates were placed, because a register
changed with the enable low: the admission enable covers a wrap or clear of
the low-grant period, the enable of an RSP receive channel the cycle in
which its link enters RUN, the link ingress enable the cycle in which an
error report drops, a port's transmit
enable a snoop flit leaving and a transmit channel following its link
state, and the SF bank enable a node sweep draining its last step. The
link's transmit flit valids are ANDed with ``i_rst_n``, as its receive
credits already were, because the gate's latch is unknown until the first
low clock phase, so the first reset edge may not reach the gated registers.

11 Errors and reset
===================

Errors are handled as given in the table below, and each is logged in
kh_regs with its kind, port, address and a count per kind.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - Action
   * - SF single-bit error
     - Corrected, row rewritten, lookup replayed from the bypass
   * - SF double-bit error
     - Entry dropped, set recorded as damaged, interrupt. Misses in the set
       snoop every connected RN-F.
   * - Poisoned data
     - Carried per 64 bits to memory and requesters. An atomic over
       poisoned bytes writes poisoned NewData and returns the poisoned
       InitialData.
   * - Data with DERR
     - Every 64-bit chunk it contributes to is poisoned
   * - SN-F RespErr
     - Returned on the requester's Comp or CompData. When the requester
       already has its completion (CopyBack, merged-Comp AtomicStore,
       back-invalidation), logged with its address and interrupt.
   * - Bad request, AllowRetry clear without credit
     - Completed by kh_admit with NDERR, no entry, no memory access
   * - Missing required CompAck
     - Logged, completed normally without waiting
   * - Response or data with no transaction, flit without credit
     - Dropped and logged

Each unit reports at most one error event a cycle on its ``o_err`` port.
Errors that a unit cannot report at once wait in report slots, one slot per
source and kind (per link channel and kind, per port and kind of stray, per
bank and kind of SF error). An error that finds its slot already held adds
one to the slot's ``count`` and keeps the first error's port and address,
so every error is counted and none is dropped. Slots are served in round
robin, which bounds the wait of a held slot by the number of slots and keeps
``count`` well below its limit of 255 (each unit asserts its own bound). The
stray CompAcks detected by kh_pocq have one slot per port, and these take
turns with the entries' flow errors.

The link's error collector (``kh_link_err``) holds an address for each of
its credit and source ID slots. The stray-data slots carry no address and
hold no address register. A held address loads when its slot takes a new
error and holds none still waiting for its report, and these load enables
are taken from copies of the held flags, one per group of 16 slots with an
address, each with a round-robin arbiter of its own. A copy loads the flags'
next value in every cycle, so it equals them from reset on, and carries the
``keep`` attribute, so synthesis does not merge it. ``a_copy_agrees`` checks
that every copy and its grant equal the held flags and the main grant, and
``a_copy_moves_on_error`` that a copy moves only on a new error or a report,
which the link ingress enable covers.

A tracker entry has two slots of its own: one for a missing CompAck, known
at allocation, and one for SN-F errors with a two-bit count. A far atomic
can raise two SN-F errors, one for its snoop response and one for the Comp
of its snoop data write, and that Comp can arrive seven cycles after the
snoop has finished (``test_atomics.FarAtomicSnoopAndWriteErrors``). The
entry's report can wait longer, because the flow errors of every context
share one round robin and leave every other cycle to pending stray
CompAcks. The second error is then merged into the waiting report, which
leaves with ``count`` 2, and kh_pocq_err passes the count on unchanged. An
entry with a single error flag absorbed the second error, so the pair was
logged as one event.

kh_regs samples the seven error ports, adds their counts per kind in the
next cycle and updates the saturating ``ERR_COUNT`` registers in the cycle
after that. The first error is captured from the sampled events. The event
counters take the same approach in three stages: the event vectors are
sampled, counted in groups of eight, and the group counts are added, before
the 32-bit counter adds the sum. Every event, error and status input lands
in a flop with nothing but its reset in front of it, so no path from
another unit ends in logic of kh_regs. The counting enable and the clear
are registered beside the samples and applied at the group count. No stage has more than an eight-input count
or one adder, so the 64 tracker enables fit 2.78 ns. The APB decode and read
multiplexer work in the setup phase and register the read data, so the
access phase needs no wait state and ``o_prdata`` comes from a flop. Clamped
configuration values are computed at the write and kept in their own flops,
so every ``o_cfg`` field is driven from a flop. The write decode of every
register is registered in the setup phase, while the address is already
stable, so a write in the access phase ANDs one flop with the strobes and
data.

The block has one reset domain. A home-node reset is a link abort. While
``i_rst_n`` is low every link request and acknowledge, credit, flit valid,
SYSCOACK and PREADY output is low and the Q-Channel outputs hold their
running values, so no port accepts a transfer. Partners zero their credits
and abandon their transactions, and every link restarts from STOP. Every
control register is reset. RAM contents are not, so the SF is swept to
invalid in at most ``SF_ROWS + 32`` cycles before the first lookup, and
requests wait in their ingress FIFOs until then.

12 Verification
===============

The testbench is cocotb with pyuvm. One transaction-level Python model of the
home node, written from the interface specification, gives the expected
memory contents, response states and atomic results. RN-F cache models
(states I, SC, UC, UD), RN-I masters and an SN-F memory model with
programmable latency and backpressure drive the ports. Scoreboards check
three invariants at the ports: at most one RN-F holds a line unique and the
presence vector covers every copy, every request receives exactly one
completion and frees its entry, and per line every observed value belongs to
one serial order of writes and atomics.

The snoop filter, the tracker, the memory requester with the line
buffers, and the links' forward slots and data receive buffers also have
unit testbenches of their own. The memory requester's drives the SN-F side
and the RN egress counts with models, and checks parked reads behind a
stalled requester, whole lines per requester, the reclaim of stuck lines,
far atomics and their busy flags, and the atomic unit's buffer ports. The
register block and the error reports of the links, the tracker and an SF
bank are tested by making two error events meet at every offset from -3 to
+3 cycles, for every pair of sources, idle and behind waiting reports
(``make test-regs``).

Tests are directed and random on fixed seeds, with backpressure, errors and
resets under traffic, and they measure the targets as the interface
specification defines them. The same testbench runs in Verilator for line
and branch coverage. The protocol (tracker states, snoop filter, retry
credits, disconnect) is model-checked in Murphi at two RN-F, two trackers and
one address, with one model of the messages and one of the SF bank pipeline
with the tracker CAM, run by ``make model``. Ordering, exclusive ownership,
loss and duplication, credit counts and bounded waits of single units are
proved with SymbiYosys (section 12.1).

12.1 Formal proofs
------------------

``make formal`` runs one proof per property, in parallel, and prints the
unit, property, engine, result, depth and time of each. It fails on any
property that is not proved, including a time-out or an undecided induction.
A proof has 420 s unless its ``.sby`` file names a longer limit, and the
proofs with the longest limits start first. The line-buffer credit proof has
1,800 s and the two longest CAM proofs 900 s, because they run beside the
simulations in CI. The table of the last run is kept in
``dv/formal/results.rst``.
Each unit sits in a harness under ``dv/formal`` that resets it in the first
cycle and drives its inputs freely within the rules its neighbours keep,
which are stated as assumptions. Where a property needs a partner, the
harness models it: the transmitter or receiver of a link, the entries in use
around the free list, and the tracker and RN-F nodes around the snoop unit.
Every property is also written once as a concurrent assertion in a bind
module (``dv/formal/kh_sva_*.sv``), which runs with the top-level and unit
testbenches.

A gated unit runs every register on the free clock in its harness, because
the clock gate is replaced by a wire. Its clock-gate property shows that no
gated register would change across an edge with the enable low, so the
gated clock gives the same behaviour. The harness of a link drives the enable
with only the terms that the link takes from that port.

A tracker entry and a victim context leave their grants out of the enable
(section 10), so their two clock-gate proofs hold under assumptions that
the tracker keeps. Each grant arrives only with its request term: the
lookup, read, decision, write, buffer, free, send, response, error, atomic
and monitor grants and the monitor's clear skip with the entry's own
request, the snoop grant and the forward choice while a snoop is pending,
the atomic done with ``amo_wait`` set and the monitor result with
``excl_wait`` set. A victim context's release, snoop, buffer, free, write
and error grants arrive only with its own requests. The entry and the
victim assert the same rules in simulation (``a_cg_gnt_open`` and one
assertion per grant), so every test checks them.

The properties are listed below. The size is that of the build named, and
the formal size (``KH_CFG_FORMAL``) has four tracker entries and two victim
contexts. A property marked bounded is checked to a fixed depth from reset,
which ``make formal`` prints. Registers without a reset start at zero in the
proofs of the CAM, the snoop unit and the line buffers. Each of them is written before it is
read, so its start value cannot be seen.

===============  =================  ===============  ========================================
Unit             Property           Size             Statement
===============  =================  ===============  ========================================
kh_rr_arb        grant_legal        8 requesters     Grant one-hot, requested, and given
                                                     whenever a request is present
kh_rr_arb        wait_bound         8 requesters     A held request sees at most N-1 grants
                                                     to others
kh_pocq_arb      grant_legal        6 requesters     As above, with first requests, with and
                                                     without the grant hold
kh_pocq_arb      grant_held         6 requesters     A grant not taken is offered again
kh_pocq_arb      wait_bound         6 requesters     At most N-1 round-robin decisions for
                                                     others, with and without the hold
kh_link_rx_ctl   handshake          1 port           Acknowledge follows the request within a
                                                     cycle, RUN follows both
kh_link_rx_ctl   stop_clear         1 port           No credit is out in STOP
kh_link_rx_chan  credit_bound       3 and 4 credits  Credits out plus flits buffered never
                                                     exceed the buffer, credits only in RUN
kh_link_rx_chan  credit_return      3 and 4 credits  Credits out equal those the partner
                                                     holds, every flit on a credit is taken
                                                     unless it is dropped
kh_link_rx_chan  cg_hold            3 and 4 credits  Clock-gate hold of the state machine and
                                                     both channel kinds, with the head slots
                                                     and the ring of the request buffer
kh_link_rx_chan  order              3 and 4 credits  A flit taken on a credit is held until
                                                     the flits ahead of it have left, and is
                                                     then the head
kh_link_rx_chan  invariants         3 and 4 credits  The older slot is valid while any slot
                                                     or the ring holds a flit, the held
                                                     ingress bits are those of the older
                                                     slot, and the count covers the slots
                                                     and the ring
kh_link_rx_chan  dat_credit_bound   3 and 4 credits  As credit_bound, for the data channel
                                                     and the count of its buffer
kh_link_rx_chan  dat_credit_return  3 and 4 credits  As credit_return, a dropped flit or
                                                     credit return is never pushed, and no
                                                     credit is out in STOP
kh_link_rx_chan  dat_order          3 and 4 credits  As order, for the data buffer
kh_link_rx_chan  dat_write_once     3 and 4 credits  A flit taken writes exactly one entry,
                                                     at the write pointer and never a live
                                                     one, a live entry's gate stays closed
                                                     and the entry keeps its flit
kh_link_rx_chan  dat_cg_hold        3 and 4 credits  Clock-gate hold of the state machine,
                                                     the credits, pointers, count and held
                                                     head bits, and of each entry behind its
                                                     own gate
kh_link_rx_chan  dat_invariants     3 and 4 credits  Both pointers one-hot at the indices of
                                                     a reference ring, the count equal to
                                                     its count, the pointers equal only
                                                     when the buffer is empty or full, and
                                                     the held head bit that of the entry at
                                                     the read index
kh_link_tx_ctl   handshake          1 port           Request changes only once the
                                                     acknowledge has followed it
kh_link_tx_chan  credit_count       15 credits       Count equals the partner's grants not
                                                     yet used, flits only on a credit
kh_link_tx_chan  credit_return      15 credits       One credit back a cycle in DEACTIVATE,
                                                     none held in STOP
kh_link_tx_chan  cg_hold            1 port           Clock-gate hold of the state machine and
                                                     the channel
kh_link_tx_chan  reserve_count      15 credits       The reserved count equals the beats the
                                                     line buffers owe plus the line-buffer
                                                     beats in the merge, never wraps, and
                                                     with the promised take stays within the
                                                     held credits until a credit return. A
                                                     line-buffer beat leaves on a
                                                     reservation and any other beat on a
                                                     spare credit
kh_link_tx_chan  reserve_credit     15 credits       The credit count of a channel with
                                                     reservations is kept as on a plain
                                                     channel
kh_link_tx_chan  reserve_cg_hold    15 credits       Clock-gate hold of the reservation
                                                     registers and the credit count
kh_pocq_free     none_lost          formal, reduced  Free list is exactly the entries not in
                                                     use, counted, with both lane pointers on
                                                     free entries
kh_pocq_free     alloc_unique       formal           Each lane takes its own free entry
kh_pocq_free     counts             formal           Low-class and closing counts match their
                                                     entries
kh_pocq_direct   waiter             formal           The first refusal sets the waiter, which
                                                     stays one valid entry that still asks,
                                                     every offer without the reserve is its
                                                     own, and the direct path binds nothing
                                                     while it is set
kh_pocq_direct   credit             formal           A send allocation follows a cycle in
                                                     which its port had room, and no two send
                                                     allocations of one port fall in
                                                     consecutive cycles
kh_pocq_direct   cg_hold            formal           No register behind the shared gate
                                                     changes while the enable is low
kh_dbuf          alloc_unique       formal           A grant takes exactly the buffers asked
                                                     for, all of them free
kh_dbuf          none_lost          formal           Every buffer in use names one owner
                                                     context and one place in it, and a
                                                     release frees exactly the owner's
                                                     buffers (bounded)
kh_dbuf          credits            formal           Each send allocation takes its port's
                                                     credits in the next cycle, every beat
                                                     sent to a requester pays a credit its
                                                     context still holds, and a free hands
                                                     back what is left on its port two
                                                     cycles later (bounded)
kh_pocq_cam      one_active         formal           At most one active context per line
                                                     (bounded)
kh_pocq_cam      arrival_order      formal           No request is active while an older
                                                     request of its line is valid (bounded)
kh_pocq_cam      links              formal           Every waiter is linked behind a waiter
                                                     of its own line (bounded)
kh_snp           done_once          formal           A group ends once, after every target
                                                     has answered (bounded)
kh_snp           cg_hold            formal           Clock-gate hold of the queues, groups,
                                                     outcomes, finished groups and reports
                                                     (bounded)
kh_sf_pkg        clean              full             A codeword checks clean
kh_sf_pkg        single_corrected   full, reduced    Every single flip is corrected
kh_sf_pkg        double_flagged     full, reduced    Every double flip is flagged and never
                                                     taken for a single one
kh_pocq_entry    cg_hold            full             Entry state holds with the enable low
kh_pocq_victim   cg_hold            full             Victim context state holds with the
                                                     enable low
kh_excl          cg_hold            full             Monitors, connected set and result
                                                     registers hold with the enable low, and
                                                     a valid request was loaded on an
                                                     enabled edge
===============  =================  ===============  ========================================

The CAM, snoop-unit and buffer-release checks are bounded, because property
directed reachability ran for 10 to 25 minutes at the formal size without an
answer and induction left them undecided. The line-buffer harness holds the
data side idle, because allocation and release never look at it. The CAM
harness gives a request the lowest or highest free context and a victim the
lowest free victim context, as the free lists do, which keeps the solvers
from trying every renaming of the contexts. It drives the CAM's one copy of
the victim line with the line itself, and the monitor harness decodes the
set flag from the request as the tracker does. The snoop unit's wait bound
(``done_bound``) needs a deeper check than the time allows, so it is left
out of ``make formal`` and runs only as an assertion in simulation. It
allows one round of the completion arbiter and two cycles for the
finished-group and report registers.

The line buffers hold their owner context and place per buffer, so the
release property compares each buffer's owner with the released context.
The receive link harness drives the drop input of one channel freely, and a
dropped flit returns its credit without a push. Its request buffer carries
a two-bit flit whose upper bit stands for the ingress bits, so the order
property also covers the register that holds the ingress bits of the older
slot. For the order
property the solver picks one flit as it is taken, and the harness counts
down the flits ahead of it as they leave. The order and invariant properties
read registers of the head slots, so their concurrent forms sit in
kh_link_rx_chan itself rather than in the bind module. There the order is
checked against a queue of the flits taken.

A second receive harness builds the data channel, with its write-once ring,
behind the link state machine, at the depths of the RN data channel (3) and
the SN-F data channel (4). It keeps a reference ring of its own, whose read
index, write index and count move on the channel's push and on the
consumer's ready. An entry is live from the push that writes it to the pop
that reads it. The entry gates are wires in the proof, so the hold property
compares each entry with its value one cycle earlier whenever its own
enable was low. The bind module ``kh_sva_link_rx_dat`` reaches the pointers
and entries by name in the generate block of the data buffer, which only the
data channels have, and checks the head against a copy of the flits kept in
its reference ring. The harness serves the upper of its two flit bits from
the head register (``HEAD_MASK`` 2'b10) and the lower one through the read
select, so the order property covers both.

Every data channel property fails on at least one of the faults listed
below, each planted in a copy of kh_link_rx_chan, at both depths unless
noted. The same faults make ``kh_sva_link_rx_dat`` fire in the data buffer
testbench (``make test-link``).

===========================================  ====================================
Fault                                        Data channel proofs that fail
===========================================  ====================================
One credit offered beyond the free entries   dat_credit_bound, dat_order,
                                             dat_write_once, dat_cg_hold,
                                             dat_invariants
Dropped flit pushed                          dat_credit_return
Write pointer moved by a dropped flit        dat_order, dat_write_once,
                                             dat_invariants
Entry written at the read pointer            dat_order, dat_write_once,
                                             dat_cg_hold
Entry gate opened only for a pushed flit     dat_cg_hold
Read pointer moved by ready when empty       dat_order, dat_cg_hold,
                                             dat_invariants
Head read at the write pointer               dat_order
Pop not counted when a push meets it         dat_credit_bound, dat_order,
                                             dat_invariants, dat_write_once
                                             (depth 3 only)
Write pointer reset to the second entry      dat_order, dat_write_once,
                                             dat_invariants
===========================================  ====================================

A partner may drop its request in the cycle after RUN is reached, while
``o_run`` is still high and no credit is out. The channel then grants a
credit in that first DEACTIVATE cycle, so kh_link_rx_ctl keeps its
acknowledge while RUN is still registered and decides the fall from the
credit count that includes the grant. The stop_clear proof covers this
sequence, which the testbench partners never drive.

The transmit harness builds an RN DAT channel with its reservation for the
three ``reserve`` properties. It drives takes as a tracker that keeps the
contract of section 3.1, and backs and line-buffer beats as line buffers
that hand back at most what they owe, and it keeps the beats owed and the
line-buffer beats waiting in the merge. With takes of one port allowed two
cycles apart, the proof fails.

The harness of the line-buffer credit proof sends lines as the tracker
does. A context granted with ``send`` sends its InitialData buffer to its
own port once, a refused send is held, and a context frees its buffers only
after the sent event of its line. The harness keeps each context's owed
count from the ports. Three contexts take part and the egress FIFOs always
have room, which keeps the depth of 12 within the time-out. That depth is
the first to reach the hand-back that follows a whole line (grant, send,
both beats, sent event, free and hand-back).

``kh_fv_pocq_direct`` proves its properties against contexts that keep their
requests until granted and a line-buffer model that grants on its free
count. The tracker grants from its own count, so the model's grant reaches
only the assertions that compare the two. The ``credit`` property checks the
spacing of send allocations over consecutive cycles only. The spacing of
three cycles is checked in simulation by ``a_send_spaced`` in the tracker
and ``a_take_on_room`` in the link.

The proofs below were not made, for the reasons given.

==============  ============================================================
Unit            Reason
==============  ============================================================
kh_mem_port     The SN-F slots share their state with the parking rows and
                the data steering, and a harness with the data cut away
                was not built.
kh_admit        Credit counts were not attempted. The unit's own assertions
                and ``test_retry`` cover them in simulation.
kh_sf_bank      The lookup wait bound of the interface specification
                (section 13.1) runs through the macro pipeline and the RAM
                wrappers, which are too large for the engines here.
Other gated     The clock-gate hold of kh_amo, kh_amo_alu, kh_admit, kh_dbuf,
units           kh_mem_port, kh_mem_drain and kh_sf_bank is not proved,
                because their gated state includes data FIFOs and RAM
                wrappers. Their hold assertions run in simulation, and
                ``make mutants`` drops enable terms of kh_amo, kh_admit,
                kh_dbuf, kh_mem and kh_sf against them.
==============  ============================================================

13 Synthesis and timing
=======================

The core is synthesized onto the ASAP7 regular-threshold standard cells at
the slow corner (SS, NLDM) with one clock of 2,780 ps (360 MHz). ``make
synth`` runs the full build and ``make synth CFG=reduced`` the reduced build
that the layout uses. Both read the same constraints, ``syn/kh_hnf.sdc``,
and the settings in ``syn/syn.mk``. The constraints are listed below.

==========================  =============================================
Constraint                  Value
==========================  =============================================
Clock period                2,780 ps
Clock uncertainty, setup    100 ps
Clock uncertainty, hold     30 ps
Clock transition            20 ps
Input delay, max and min    834 ps and 139 ps (30% and 5% of the period)
Output delay, max and min   834 ps and 56 ps (30% and 2% of the period)
Output load                 5 fF
``i_rst_n``                 Input delays as above, false path to register
                            data pins
``i_qreqn``                 No input delay, false path (asynchronous)
Synchronizer second stage   Hold uncertainty 0 ps at its clock pin
Clock-gate enables          Maximum delay of 2,600 ps (the period less
                            180 ps) to the ``ENA`` pin of every gate
==========================  =============================================

The reset net is unbuffered until placement builds its tree, so synthesis
does not time it into the registers. Its paths into the clock-gate enables
are timed, because a gate that misses the reset edge keeps its registers out
of reset. Every other input is timed with its minimum and maximum delay.
``i_qreqn`` is asynchronous and reaches only the synchronizer's first
stage, so it is a false path. The path between the two stages is timed.
The layout places the second stage beside the first on one clock net and
the report checks it (section 13.4), so the variation between clock
branches, which the hold uncertainty covers, does not apply to that path,
and its hold uncertainty is 0 ps. Without that exception the direct wire
between the stages missed hold by 7 ps at BC before layout. The path from
the wake inputs to ``o_qactive`` is timed by the port delays. Synthesis
keeps the synchronizer's instance as written (``set_dont_touch`` in the
synthesis script), so its flops are neither merged nor retimed and no gate
is added between them.
A sub-block laid out alone with a gated clock port (``i_gclk``) takes the
same clock at that port, at each of its bits where it is a vector, as in the
data merge with one bit per port.

The hold uncertainty is set apart from the setup uncertainty. A hold check
launches and captures on the same clock edge, so the jitter between
successive edges that the setup figure covers does not apply to it. The
30 ps left for hold cover the variation between clock branches that the
propagated clock of the layout does not show. Synthesis times setup only.

A gate's clock pin is reached ahead of the registers behind it, by the delay
of the gate and of its own branch of the clock tree. After clock tree
synthesis of the ``amo`` block the gates' clock pins were reached at 24 ps
and their registers at 186 to 208 ps, which sets the margin at 180 ps.
Synthesis and placement time with ideal clocks, which hide this lead, so the
maximum delay above takes it off the period of every path into a gate
enable, from registers and ports alike. The clock uncertainty and the
cell's setup time still count against the limit. The limit stays in force
after clock tree synthesis, where the propagated clocks show the real lead
as well, so from then on the enables are timed about 180 ps pessimistically.
A clock-gating check (``set_clock_gating_check``) cannot carry the margin,
because neither synthesis nor the router applies it to the setup check of a
library gate.

13.1 RAM macros
---------------

With ``KH_RAM_MACROS`` defined, which synthesis does, the RAM wrappers place
an array over 4,096 bits in the platform's macros and keep smaller arrays in
flops. A one-port array uses ``fakeram7_64x256`` up to 64 rows and
``fakeram7_256x256`` above, and a 1R1W array uses ``fakeregfile_64x64``. An
array is split in depth and width into as many macros as it needs, and the
read data of a depth split is chosen by the registered row bits. The
one-port macros have no write mask, and the wrappers write whole rows in
both kinds. The mapping is shown in the table below.

==========================  =========  ==========  =======================================
Array                       Build      Size        Macros
==========================  =========  ==========  =======================================
SF macro (16 per build)     full       512 x 176   2 x ``fakeram7_256x256`` each, 32 in all
SF macro (16 per build)     reduced    64 x 188    1 x ``fakeram7_64x256`` each, 16 in all
Line-buffer data            both       64 x 256    4 x ``fakeregfile_64x64``
SN-F park buffer (2)        both       64 x 256    4 x ``fakeregfile_64x64`` each, 8 in all
==========================  =========  ==========  =======================================

Each macro row has its own clock gate, and a 1R1W macro one for its read
clock and one for its write clock, so a read clocks only the row it reads
(section 10). The flop arrays take the same gates, so simulation sees the
clocking of the macros. The power-state model of ``kh_ram_sp`` stays on
the free clock, so an array that was off reads as X until it is written,
whatever its gates did meanwhile. Each wrapper asserts that no block is
read or written with its gate closed (``a_cg_hold_read``,
``a_cg_hold_write``).

Simulation keeps the flop arrays by default, with the error-injection tasks
and the power-state model of ``kh_ram_sp``. The simulation models in
``syn/models`` let the macro build run too (``-DKH_RAM_MACROS`` with the
three model files), and ``test_flows`` passes on it. Error injection reaches
only the flop array, so the error tests run on the default build. The off
state reaches both builds, through the lost rows of ``kh_ram_sp``.

13.2 Results
------------

Timing is static timing of the synthesized netlist, with wire loads estimated
from the area and no buffering beyond that of synthesis. Synthesis also
reports an estimate that adds the buffering of layout, which is less strict
and is not quoted. The figures below were measured by ``make synth`` and
``make synth CFG=reduced`` on the RTL of this release, one run of each,
beside those of release 1.3. The clock gates are counted by ``make area``.
Areas include the macros.

==============================  ==========  ==========  ==========  ==========
Figure                          Full        Reduced     Full, 1.3   Red., 1.3
==============================  ==========  ==========  ==========  ==========
Cells                           718,610     532,632     709,366     522,054
Registers                       120,188     102,058     118,576     100,661
Clock gates                     346         282         346         282
Area (um2)                      186,674     100,389     185,721     99,110
Worst setup slack (ps)          -13.7       +90.1       -120.5      -41.3
Total negative slack (ps)       -22.1       0           -1,397      -834
Failing endpoints               2           0           38          32
Endpoints within 50 ps of fail  6           0           85          4
==============================  ==========  ==========  ==========  ==========

The reduced build meets the clock. The full build misses it at two
endpoints, both a tracker entry's state into the atomic unit's request
register (``accept_req_r``, -13.7 ps at worst), and the six endpoints
within 50 ps are that register, the SF bank result into the tracker CAM
and the snoop unit's completion flags. The reduced build's worst path runs
from the register block's ``HIGH_RESERVE`` field through admission into an
RN request buffer.

The builds made on the way to this RTL are listed below. Each row is one
build of each kind, with the changes of the rows above it.

==================================================================  ==========  ==========
RTL                                                                 Full (ps)   Red. (ps)
==================================================================  ==========  ==========
Release 1.3                                                         -120.5      -41.3
Held DAT credits and first waiter, receive link, admission and      -258.9      +18.5
memory requester changes
Data head fields held, tracker issue arbiters, snoop-filter copies  -114.0      -74.3
Line-buffer allocation restructured                                 -0.5        -71.5
Admission claim bases and link error copies (this release)          -13.7       +90.1
==================================================================  ==========  ==========

``make area`` divides the last run's netlist among the top-level units. A
numbered combinational cell is counted in the unit of the nearest register,
macro or clock gate that it feeds. The full build of this release divides
as shown in the table below. The links hold about half of the registers,
most of them in the egress FIFOs of the data merge and the receive buffers
of fourteen ports, each sized to its credit loop.

=========  =========  =========  ======  ==========  ==========
Unit       Cells      Registers  Macros  Area (um2)  Macro area
=========  =========  =========  ======  ==========  ==========
kh_link    245,575    59,094     0       35,227      0
kh_admit   11,333     1,218      0       1,476       0
kh_pocq    175,054    15,889     0       20,591      0
kh_sf      119,168    14,780     32      103,846     88,060
kh_snp     27,973     4,598      0       3,593       0
kh_mem     56,703     9,205      8       9,502       1,835
kh_dbuf    38,749     8,175      4       6,498       917
kh_amo     12,257     2,457      0       1,722       0
kh_excl    13,298     2,566      0       1,830       0
kh_pwr     668        82         0       82          0
kh_regs    17,832     2,124      0       2,306       0
Total      718,610    120,188    44      186,674     90,812
=========  =========  =========  ======  ==========  ==========

Synthesis does not give a stable figure for a path that a change did not
touch. Synthesis sizes its cells for the buffering that layout will add, while
the static timing above has none, so a path through a small cell that drives
30 to 80 loads can move by 100 to 300 ps from one build to the next with no
change to its logic. The timing changes of section 13.3 therefore lower the
fan-out of such registers with kept copies, or move the decision a cycle
earlier, rather than shorten a path by a few gates. A build at high effort
on the RTL of the third row gave -216.1 ps
in the full build and is not used. A build of one RTL is repeatable.

13.3 Timing changes
-------------------

The changes below were made to close timing. Each keeps the unloaded
latencies of section 4, whose table already counts the registered direct
snoop.

* The SF bank chooses its L3 bypass a cycle ahead from registered state, and
  the compare takes the changed way from its own select flop. The row compare
  and the merge were in front of the tag compare.
* The flop pseudo-LRU tree of a set and the occupancy count are written a
  cycle after the lookup that changes them. The next lookup reads a pending
  tree update from its holding register.
* The victim buffer registers the grant and the take-back before they change
  its valid bits, and writes the line, presence and state a cycle after the
  grant. Until then the take-back compare reads the pending copy and the
  valid view is formed from the registered events. The victim is picked by
  AND-OR on the one-hot grant.
* A tracker entry's clock-gate enable is formed from its own state, its
  requests to the tracker's arbiters, the events it waits for, the
  allocation and the registered wake and release signals (section 10). No
  grant, arbiter, shared count or CAM compare lies on the path, which had
  run from one entry's state through every arbiter of the tracker into the
  64 gates. The enable is high in some cycles where the entry asks and is
  not granted, so ``CNT_CG_TRK`` per allocated request rises.
* The direct snoop's count of line buffers in use (``buf_used_r``) adds the
  take and the free of the cycle before from two event registers, which
  hold the count of the granted allocation and the count of the granted
  free, each taken on the one-hot grant. The count therefore lags by one
  cycle. The decision reads no room register. It forms the buffers in use
  at the start of the decision cycle from flops alone, as the count plus
  the registered take less the registered free, and takes the direct path
  only while that sum plus 3 is at most ``NUM_DBUF - DBUF_RESERVE - 1``
  (27). The 3 covers an engine allocation of an atomic's three buffers in
  the decision cycle, which the decision cannot see, and a free in that
  cycle is not counted. The direct allocation of one buffer without the
  reserve one cycle later then finds at most 27 buffers in use, which the
  line buffers grant, so the direct path is taken with 24 or fewer buffers
  in use and never asks for a buffer that is not there
  (``a_direct_buffer_granted``). The two event registers
  keep the tracker's shared enable high while they are set. Neither latency
  of section 4 changes, because the count is zero when the tracker is idle.
* ``kh_rr_arb`` builds its lowest-request pick and its pointer update from a
  log-depth prefix OR instead of subtracts.
* The data buffers take their consumer's ready into the one-hot read
  pointer, the count and the credit offer only, and present the head as an
  AND-OR of the entries on that pointer (section 3). A head read through
  the binary pointers of a flop FIFO had cost up to 800 ps.
* The forward slots of kh_link are placed from the snoops offered at the
  SNP egress and the valid bits, and written only when the snoop leaves. The
  lowest offering port takes the lowest free slot and the highest port the
  highest, and at most two forwards to one requester are offered at once, so
  neither a link acknowledge nor a received flit reaches the placement. A
  slot freed by a received flit is reused in the next cycle at the
  earliest. A received data flit is written to the entry at its buffer's
  write pointer whatever the stray check decides, so the check reaches only
  the pointer and the count.
* kh_excl and kh_amo clock their request registers through gates of their
  own, opened by the tracker's request valid (for kh_amo, an accepted
  request), which leaves the tracker early. The request arrives late from
  the tracker's arbiter select, so it still meets no load mux. A load mux
  on the valid had left kh_excl's request register 20.1 ps short in one
  full build.
* kh_excl registers ``o_any_valid`` from its next monitor state and the
  set entering its request register. The flag has the same value as before
  in every cycle, and the tracker's clear skip, monitor arbiter and request
  select start at that flop instead of at the request decode of kh_excl.
* kh_amo starts the reads of an atomic request a cycle after it accepts the
  request. Its ALU decodes the request with the TxnData beat, so the first
  stage no longer starts at the request queue, and forms the 64-bit sum and
  compare in one stage with a prefix adder and block comparator. The ALU has
  three stages instead of four, so an atomic takes the same eight cycles
  from accept to done as before.
* The admission entry budget is formed from the output registers and a
  spent-credit flag instead of a count of last cycle's spent credits
  (section 6).
* The four admission budgets compare the tracker's counts with sums of the
  register terms, in place of a saturated sum of four or five operands that
  took about 900 ps from a register of kh_admit (section 6). The address
  and legal bit of a rejected request are taken on the one-hot reject grant.
  kh_admit clocks each lane of its allocation register through a gate of
  its own, open while a usable head waits on the lane, which covers every
  pick. The pick and its flit select come late through the budgets and meet
  no load mux. In the reduced build (``make synth CFG=reduced``) a load mux
  on that condition left the register 2.4 ps short, and a load on the pick,
  which enables some 170 flops per lane, left the request ready into the
  links 32.9 ps short.
* The admission reject arbiter forms its round-robin pick and next pointer
  for each of the four ways in which the two credit grants can fire, and
  the fired grants choose among them last. The grants come from the
  tracker's counts through the budgets, and as a mask on the reject
  candidates they had failed the arbiter's pointer by 46.4 ps in the
  reduced build.
* Each admission lane arbiter forms its pick and next pointer for the four
  values of its lane's resend room and fresh allowance, and these two
  flags, which come from the tracker's counts through the budgets, choose
  among them last. The pick had been formed after the flags, in front of
  the request ready and of the allocation's flit select, and one full build
  failed both by up to 83.7 ps. The next pointer of these arbiters and of
  the reject arbiter is taken from the prefix of the requests themselves,
  which equals the prefix of the pick, so no second prefix follows the pick.
* Each REQ flit is checked and classified as it enters its ingress buffer,
  and kh_admit picks from the stored bits (section 6.1). The request buffer
  keeps two head slots, and a pop clears a valid bit and inverts the
  older-slot register, so the ready no longer reaches the flit registers
  (section 3). The head read is a two-way select on a flop, and the
  ingress bits of the older slot are held in a register of their own. The
  threshold of the register block
  reaches only the four-bit compare at each port. Neither latency of
  section 4 changes.
* ``kh_snp`` takes its request ready from the target queues alone. A full
  queue of one node holds back snoops to the others until it drains.
* The tracker decides a flow's first snoop from the lookup result alone,
  reading the plan and forward fields that the lookup carried through the
  snoop filter, and registers the snoop, its buffer allocation and the
  forward choice. The snoop enters kh_snp and the buffer is bound one cycle
  later, so the single-owner hit's forwarding snoop takes 8 cycles, exactly
  the interface specification's limit (section 12.3) and one more than
  before.
* Memory read decisions, memory writes and line-buffer reads leave the
  tracker from output registers. Each adds a cycle to a step that is not on
  a latency path of section 12.3.
* kh_snp registers its finished groups before the completion arbiter.
* kh_regs samples its error and counter events with no load condition or
  counting enable in front of the flops. The enable and the clear of the
  counters are registered and applied one stage later, so the counts and
  their latency are unchanged.
* The SF bank decides its write, bypass and pipeline state as if the
  victim were placed and ANDs the shared victim grant in last. Its victim
  request takes a miss's next state from the take-back alone, not from the
  hit entry, and the victim buffer receives the chosen entry as a one-hot
  mask formed before the grant.
* kh_mem registers the tracker's reads, decisions and writes at its input,
  and a read that finds its port's request queue empty bypasses the queue
  (section 8).
* kh_mem's drain reads each RN port's room from a register and takes the
  drained slot's beat, route and port by AND-OR on the one-hot grant.
* The data receive buffers hold the head fields that their consumers decode
  in a register (``HEAD_MASK``, section 3): the opcode and ``tgt_id`` of an
  RN buffer, which form the forward decision and the valid into the line
  buffers' source arbiter, and the opcode, TxnID and DataID of an SN-F
  buffer, which kh_mem decodes into its ready.
* kh_mem loads its output stage from the drain stage whenever that stage
  holds a beat, so the line buffers' write ready enters the output load,
  the drain pick and the slot flags at their last gate. The room of each RN
  port is compared for both outcomes of the cycle's pick, and the drain
  arbiter forms its pick in groups of eight slots (section 8).
* kh_dbuf finds a context's buffers by comparing the owner held with each
  buffer, in place of arrays of 80 contexts indexed by context number. Its
  grant selects a free-count flag by the request size, and the byte levels
  and poison of a granted buffer are cleared from the registered grant, so
  the lookup result reaches no more than the map and the grant.
* An incoming beat's context is compared with every buffer's owner at the
  write arbiter, a stage ahead of the merge, and the merge selects the old
  byte levels and poison by the one-hot hit. A buffer freed in between drops
  out of the hit, so its beat is a stray. Whether the context holds three
  buffers is also found at the write arbiter. The hit row loads its merged
  levels and poison without waiting for the write decision, because a beat
  that takes no byte merges to the row's own value. The hit is taken only
  while a beat is in the merge stage. The stage's registers keep the last
  beat, and its owner match can name buffers given since to other contexts,
  two of them in the same place.
* Each line buffer's clock-gate enable is formed from the registered grant,
  the registered owner match of the merge stage, and the write stage. A send is registered in kh_dbuf before its buffer is looked
  up.
* The SF bank finds whether a hit changes its entry for every way beside the
  tag compare, comparing only the presence and unique bits, and the match
  picks the result. The hit entry's select, its next state and a compare of
  the whole entry had been in series with the tag compare on the path into
  the bypass flags.
* The SF bank's L3 row copies load on every valid L2, with a repaired way
  chosen by its own error flags. A sweep step never reads the copies back,
  so the row-wide mux and enables no longer wait for the error summary.
* kh_mem registers ``o_wr_ready`` (section 8, ``a_wr_ready_load``), so the
  slot check of a leaving write stays out of the tracker's write arbiter. A
  read slot freed by its last beat, which comes late from the line buffers'
  write grant, is added to the room of the next cycle last. kh_mem has one
  write register, which loads only with a valid write.
* kh_dbuf forms its free-count flags from the map's registers in the cycle
  of the request, in place of flags registered a cycle ahead from the grant
  and the freed count. The tracker's allocation request only selects a
  flag, and its grant and the freed context, which is compared with every
  owner, reach no further than the map. Either path had failed into the
  registered flags, by up to 74 ps in the full build (``make synth``).
* kh_dbuf's grant does not look at the held credits. The tracker registers
  each context's credit room flag a cycle ahead and holds it low for the
  two cycles after its port is offered a send allocation, so the arbiter
  reads one flag register per request (section 5.2). The one-hot grant
  picks the asked port from each context's own decoded port, which keeps
  the payload select off the flags.
* kh_dbuf loads the take pulse from the grant, and the InitialData
  buffer's owed count in the next cycle from the take pulse and the
  registered grant mask, so the grant does not reach the owed counts. The
  freed context, which is compared with every owner, reaches only the free
  mask register. The leftover is read from that register and the owed
  counts in the next cycle, so ``o_crd_take`` and ``o_crd_back`` leave
  kh_dbuf from flops.
* The link's room flag and unreserved flag leave from registers. The take,
  which comes from a register of kh_dbuf, is added to the registered counts
  and compared with the held credits at five offsets, and an unreserved
  beat of the cycle only selects between adjacent compares, so the data
  merge's arbiter and the transmit channel's ready stay off the compares
  (section 3.1).
* kh_dbuf decodes whether a beat comes from the atomic unit or an SN-F port,
  and the beat's byte level and buffer place, from the one-hot write grant
  and the flit as the beat enters the merge stage (section 8). The source
  number had been compared there first, in front of the place select of
  every buffer's hit, and the read arbiter's path from the merge stage had
  started at the source-kind flags.
* kh_dbuf decodes the port of its registered send as the send is loaded, and
  registers each port's send room from the queue count, the registered send
  and the send being taken, with the read grant's pop picking last.
  ``o_send_room`` is then a flop, where the room select had failed in front
  of the arbiter by up to 78.7 ps in the full build. The tracker's send
  arbiter ranks the entries whose port has room, and the ready of the line
  buffers only advances its pointer and takes the grant. The sends and their
  order are the same in every cycle.
* The tracker grants line buffers from its own count of buffers in use.
  Each context's fit is formed from the count and its own request ahead of
  the buffer arbiter, so the grants to the entries, the first waiter and
  the count of buffers taken do not wait for the grant of kh_dbuf, which
  ``a_grant_counted`` checks equal. The waiter flag has a kept copy per
  group of 16 contexts, and the direct allocation flag one per group of 16
  entries and one each for the payload select and the port offer
  (section 5.2).
* kh_dbuf loads the owner, place and port of every request into the picked
  buffers, granted or not, so their load enables come from the picks of
  the used flags alone. The grant only qualifies the used flags, the clear
  mask and the take pulse (section 8).
* kh_dbuf_rd takes a read line's poison and byte levels in the data out
  cycle by the registered row, so the row select of those arrays is off the
  read grant path (section 8).
* The write, decision, send and monitor arbiters of kh_pocq_issue pick in
  groups of eight entries and select each group's payload while the groups
  are ranked, and take the next pointer from the requests, so neither the
  payload select nor the pointer waits for an encoded grant index. The
  tracker decodes the monitor's set flag beside the arbiter
  (``o_excl_set``), so kh_excl's any flag does not wait for the payload
  select (section 5.1).
* kh_sf registers copies of the victim line, one per 16 contexts
  (``VICTIM_COPIES``), and each group of CAM contexts compares against its
  own copy, so no flop drives the line compares of every context
  (section 7).
* Each SF bank holds its L3 sweep row select in one flop per way and one
  for the in-row pseudo-LRU bits of each macro, where one flop ANDed with
  the macro write enables had driven every bit of every row ahead of the
  victim pick (section 7).
* kh_admit registers its claim bases a cycle ahead, with the credit spent
  by an error completion folded in and selecting last, so that credit
  passes no adder on its way to the request ready and the receive buffers
  of the request links (section 6).
* The link error collector takes the load enables of its held addresses
  from kept copies of the held flags, one per group of 16 slots with an
  address, each with an arbiter of its own, so no flag drives the enables
  of every address. The stray-data slots hold no address (section 11).
* The register block decodes the register of an APB write in the setup
  phase, or in an access phase that waits, into one select flop per
  register, and the access phase ANDs that flop with the strobes and data
  (``a_wr_sel_port`` checks every write against the former decode of the
  port address). The port address had passed the register decode on its
  way into the counter clear, which flushes every event sum stage, and
  failed by 71.6 ps in the full build. Accesses at the ports are unchanged.
* Each SF bank finds whether a lookup or sweep step follows in the next
  cycle, and its row, from flops as if the L2 row had no error, and the
  error summary is ANDed into its bypass flags last. An error holds L2, so
  no read follows it. The read's go had run from the macro read data through
  the syndrome and a net of some 115 loads into the changed-way flags, which
  failed by up to 32.0 ps in the reduced build.
* The atomic arbiter of kh_pocq_issue picks in groups of eight entries and
  selects each group's request while the groups are ranked, like the write,
  decision, send and monitor arbiters. It had encoded its grant into an
  index and read the request through a 64-way select by that index, which
  left kh_amo's intake register 53.5 ps short in the full build. A grant
  that kh_amo does not take is held by keeping only that entry's request
  for the next pick, so the hold adds one AND gate ahead of the arbiter
  instead of a select behind it. The grants, the pointer and the request
  are those of ``kh_pocq_arb`` with its hold in every cycle
  (``a_amo_order``, ``a_amo_select``), so no latency changes.

13.4 Layout
-----------

The reduced build is laid out block by block by ``make pnr``, in the stock
OpenROAD-flow-scripts flow on the ASAP7 platform, from the synthesized
netlist of each block and the constraints of section 13. Each block is
synthesized alone with the macro build and the reduced sizes, then placed,
given its clock tree, routed and finished at 2,780 ps. Timing is signed off
at two corners, WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), with the
parasitics extracted from the routed layout. The RAM macros have one timing
view, which serves both corners. The settings are in ``syn/pnr/config.mk``.

The units are laid out whole, except for the snoop filter and the links,
whose synthesized size is far above that of the other units. The snoop
filter is laid out as one bank (``kh_sf_bank``, bank 0) and the victim
buffer. The links are laid out as the RN data merge at two of its twelve
ports, since one port's FIFOs alone come to about 13,000 cells, and one
data receiver at the width of a data flit. The blocks are listed below.

==================  ======================  ==========================
Block               Module                  Stands for
==================  ======================  ==========================
``admit``           ``kh_admit``            Unit
``pocq``            ``kh_pocq``             Unit
``excl``            ``kh_excl``             Unit
``snp``             ``kh_snp``              Unit
``mem``             ``kh_mem``              Unit
``dbuf``            ``kh_dbuf``             Unit
``amo``             ``kh_amo``              Unit
``pwr``             ``kh_pwr``              Unit
``regs``            ``kh_regs``             Unit
``sf_bank``         ``kh_sf_bank``          One of 4 SF banks
``sf_vb``           ``kh_sf_vb``            SF victim buffer
``link_dat_merge``  ``kh_link_dat_merge``   RN data merge, 2 of 12 ports
``link_rx_dat``     ``kh_link_rx_chan``     One of 14 data receivers
==================  ======================  ==========================

The reset is a false path into register data pins until clock tree
synthesis, because its net is unbuffered before placement, and it is timed
from then on. A block whose ports need more die edge than its utilization
gives gets a square die sized by its pin count (``syn/pnr/die_area.py``).

Clock tree synthesis builds one tree from ``i_clk`` through the clock
gates. Its sinks are the register clock pins and the macro clock pins, and
each gate is a node of the tree whose branch is built with the rest. The
RAM macros take their clocks from gates of their own (section 13.1). These
gates are placed two or three cells from the clock port, and a short branch
of buffers leads from each gate to its macro clock pins: one buffer where a
gate drives one macro (``sf_bank``), two to four where it drives a row of
four (``dbuf``). The tree balances the registers among themselves but not
the macro clock pins, which it leaves 130 to 290 ps ahead of the registers
at WC. It did the same with the macros on the free clock before the gates
were added. The early macro clock takes time from the paths into the macros
and adds it to the paths out of them. Because the macros have one timing
view at both corners, the hold checks from the macro outputs into registers
are closest at WC, where the registers' clock is latest. Every path into or
out of a macro keeps its margin (section 13.4.1), so no setting was changed
for the macro pins.

The gates of the macros are reached 220 to 410 ps ahead of the registers,
which is more than the 180 ps lead of section 13. That lead only stands in
for the tree before it is built. Once the tree is in, the propagated clocks
time every enable against the arrival at its own gate, with the 180 ps still
taken off, so a longer lead is timed as it is. An enable that synthesis
meets with less than its gate's lead to spare, 220 to 410 ps for the macro
gates here, can therefore fail after clock tree synthesis. The enables of the
macro gates keep more than 580 ps after it (section 13.4.1).

The hold uncertainty of 30 ps and the hold margin below count against
every hold check, so many register to register paths still get hold
buffers. Input paths need the most, because the minimum input delay is counted from the ideal clock
edge and the capturing register's clock arrives 150 to 250 ps later at BC.
Hold is repaired at the three points listed below, each with the parasitics
known at that point. After clock tree synthesis the flow's own pass stops
at a fifth of the instance count, and a second pass may add as many buffers
as there are instances.

==========================  =====================  ===========  ==============
Point                       Parasitics             Hold margin  Buffer limit
==========================  =====================  ===========  ==============
After clock tree synthesis  Placement estimate     20 ps        100% of cells
After global routing        Global route estimate  20 ps        20% of cells
After detailed routing      Extracted              5 ps         10% of cells
==========================  =====================  ===========  ==============

The margin of 20 ps covers the difference between the global route
estimate and the extracted layout. Without it, ``dbuf`` and ``mem`` missed
hold at BC by 8.7 and 7.8 ps, on 65 and 87 register paths whose hold slack
fell by up to 16 ps from the estimate to the extraction. The worst were
``in_flit_r`` to ``wr_data_r`` in ``dbuf``, whose capture clock arrives
30 ps after the launch clock, and ``wr_r`` to the port opcodes in ``mem``.
No miss ended at a port or a macro pin, so the macro halo stays at 2 um.
The write-data pins of the ``dbuf`` macros lost up to 112 ps from the
estimate but kept 15 ps of slack.

The repair after detailed routing runs only where the extracted layout
misses hold. It adds hold buffers, places them, routes the changed nets
again in an incremental global and detailed route, and writes the DRC
report of the block anew. Run on ``dbuf`` with no margin, it took the
routed layout from -8.8 ps to 12.0 ps of hold slack with 398 buffers. With
the margin it is not needed on either block.

A block passes when every net is routed, the router reports no DRC
violation, setup and hold slack are not negative at either corner, and the
equivalence checker proves the routed netlist equal to the block's RTL,
with the macros compared at their pins. ``syn/pnr/pnr_report.py`` reads the
flow's reports and prints one line per block. ``make pnr`` fails if any
block fails, if a status file, report, section or line is missing or not
understood, or if a corner has no timed path. ``make pnr-equiv`` runs the
equivalence checks alone.

The sign-off report also writes a clock report of each block
(``syn/pnr/clock_report.tcl``), which ``make pnr`` prints as two further
tables. The first gives the clock arrival at the registers, at the macro
clock pins and at the gates that drive them, late at WC and early at BC.
The second gives the worst slack of the two corners at the enables of
those gates and on the paths into and out of the macros. A clock report
that is missing or not understood fails the block as well.

The Q-Channel synchronizer's two flops are kept together by
``syn/pnr/sync_place.tcl``, sourced after the floorplan and before detailed
placement. The wire between them is set dont-touch after the floorplan, so
no repair buffers it, and the second stage is moved beside the first before
detailed placement, which legalizes the two as neighbours. The sign-off
report gives, under ``qchannel``, the distance between the centres of the
two stages, the number of cells on the path between them, whether the wire
is kept and whether both stages take their clock from one net, and the
worst setup and hold slack from the wake inputs to ``o_qactive``. The
``pwr`` block fails when the stages lie more than 2.0 um apart (one flop
width is 1.08 um), when any cell sits between them, when the wire is not
kept or the clock nets differ, or when the wake path is not timed. A
synchronizer found in another block fails that block. Laid out with the
script, the stages of ``pwr`` were 1.46 um apart with nothing between them.
Laid out without it, they were 0.81 um apart and unbuffered, but the wire
was not kept, and the block failed.

Each block keeps the status of its synthesis, layout and equivalence check
in ``build/pnr/<block>``, so a failure in one block does not stop the
others. The full run is started as ``make -j4 pnr PNR_CORES=2``, which lays
out four blocks at a time on two threads each. Synthesis runs one block at
a time. A layout takes up to 2 GB of memory and leaves about 2 GB of files.
A block is run again only when the RTL, the constraints or the layout
settings change, and its folder must be deleted to run it again otherwise.

13.4.1 Results
~~~~~~~~~~~~~~

The figures below were measured by ``make pnr`` with the settings above.
The eight blocks whose RTL changed in this release were laid out on its
RTL, beside their laid-out cells of the last layout. The other five blocks
keep their figures and the RTL of release 1.3, 1.2 or 1.1, as the RTL
column gives (1.4 is this release), beside their laid-out cells of the
release before. Release 1.0 had a hold uncertainty of 100 ps, as for setup.
Synthesized cells are those of the block's own synthesis, and laid-out
cells add the clock tree, buffers and hold buffers, without fill and tap
cells. The synthesized cells of ``pwr`` were not counted. Slacks are in ps,
and the run time is that of the layout alone on two threads of a machine
that ran other work beside it.

================  ===  ==========  ==========  ==========  =======  =====  ========  =======  ========  =======  ===  ========  =========
Block             RTL  Synth       Laid out,   Laid out    Area     Util   Setup WC  Hold WC  Setup BC  Hold BC  DRC  Time (s)  Equal
                       cells       before      cells       (um2)
================  ===  ==========  ==========  ==========  =======  =====  ========  =======  ========  =======  ===  ========  =========
admit             1.4  11,452      14,644      14,591      1,695    38%    69.5      36.5     554.6     20.1     0    71        proved
pocq              1.4  51,819      61,313      60,432      7,212    39%    242.6     38.4     620.8     19.4     0    208       proved
excl              1.4  11,066      14,446      14,421      1,852    42%    726.4     79.6     881.9     25.0     0    95        proved
snp               1.2  15,324      19,279      19,310      2,405    41%    644.7     39.9     842.9     19.0     0    545       proved
mem               1.4  41,822      67,189      69,893      10,086   46%    115.3     36.4     598.5     18.6     0    327       proved
dbuf              1.4  39,463      63,606      64,093      8,752    9%     142.5     61.7     583.5     15.3     0    311       proved
amo               1.1  11,160      26,975      15,098      2,073    43%    832.7     36.3     923.6     18.7     0    1,398     proved
pwr               1.3              763         827         90       48%    734.6     53.1     888.1     19.6     0    32        proved
regs              1.2  9,870       14,500      14,656      1,868    46%    1,089.9   32.8     1,452.2   19.0     0    136       proved
sf_bank           1.4  18,426      23,944      23,384      9,165    37%    126.8     42.3     662.3     19.6     0    154       proved
sf_vb             1.1  6,892       11,657      7,707       975      39%    224.7     52.8     633.4     20.2     0    237       proved
link_dat_merge    1.4  28,075      55,021      54,723      6,271    31%    214.8     60.1     612.4     20.0     0    122       proved
link_rx_dat       1.4  4,776       7,557       7,832       959      48%    861.9     50.4     939.2     17.2     0    91        proved
================  ===  ==========  ==========  ==========  =======  =====  ========  =======  ========  =======  ===  ========  =========

Every net is routed in every block, and the repair after routing was not
needed in any of them. The blocks with macros (``dbuf``, ``sf_bank``) and
the data merge, which has many ports, have dies sized by their ports,
hence their lower utilization, and ``mem``, which also has macros, is
sized by utilization. The data merge takes its clock at each bit of its
per-port gated clock port. Two units, ``pocq`` and ``mem``, are laid out
whole although their synthesized size is above 40,000 cells. The data
receiver ``link_rx_dat`` is an SN-F port's, with the head fields of
section 3 held in its register.

The clock figures below were measured by ``make pnr`` on the three blocks
with macros, in the runs of the table above. In ``sf_bank`` each of the
four macros has a gate of its own, in ``dbuf`` a read gate and a write gate
each clock the four macros of the row, and in ``mem`` each port's parking
RAM has a read and a write gate. The clock arrival in ps is given in the
table below, late at WC and early at BC.

=======  ==========  =============  =============  =============  =============  =============  =============
Block    Macro       Registers,     Macro pins,    Macro gates,   Registers,     Macro pins,    Macro gates,
         clock pins  WC             WC             WC             BC             BC             BC
=======  ==========  =============  =============  =============  =============  =============  =============
sf_bank  4           291.5 - 300.6  127.2 - 141.5  43.7 - 55.9    144.8 - 150.6  65.6 - 71.9    26.8 - 33.3
dbuf     8           373.5 - 443.7  211.7 - 216.6  90.1 - 90.1    197.1 - 244.0  113.9 - 117.5  57.1 - 57.1
mem      16          358.9 - 395.0  185.5 - 201.9  45.2 - 57.6    191.7 - 218.8  91.8 - 112.7   24.9 - 39.2
=======  ==========  =============  =============  =============  =============  =============  =============

The worst slack of the two corners at the enables of the macro gates and on
the paths into and out of the macros is given in the table below, in ps.
In ``sf_bank`` and ``dbuf`` the worst hold path at WC runs from a macro
output into a register, where the early macro clock meets the late
register clock.

=======  ============  ===========  ============  ===========  ============  ===========
Block    Enable setup  Enable hold  Into, setup   Into, hold   Out, setup    Out, hold
=======  ============  ===========  ============  ===========  ============  ===========
sf_bank  971.4         157.2        917.7         48.1         271.1         42.3
dbuf     509.0         185.2        681.9         78.1         854.6         96.6
mem      519.9         300.4        673.4         34.8         2,032.1       36.4
=======  ============  ===========  ============  ===========  ============  ===========

13.5 Netlist checks
-------------------

The synthesized netlist of the reduced build (``make synth CFG=reduced``)
runs in the simulator with the platform's cell models and the macro models
of ``syn/models``, without delays. The netlist is synthesized again when
the RTL or the constraints are newer than it. Two checks use it, listed
below.

==================  ===========================================================
Target              Check
==================  ===========================================================
``netlist-sim``     ``test_smoke`` through ``kh_tb``, built with
                    ``KH_TB_NETLIST``
``netlist-xcheck``  Every register starts unknown, and ``kh_xcheck_tb`` holds
                    reset for 32 cycles with the inputs idle. Each valid,
                    credit, link request and acknowledge, SYSCOACK, Q-Channel,
                    APB ready and error and interrupt output must be known at
                    the end of reset and for 64 cycles after it
==================  ===========================================================

The netlist keeps none of the testbench's internal observation points, so
``KH_TB_NETLIST`` ties the clock-enable, SF macro enable and error event
observations to zero and leaves the way count and AMO region to the
registers. Those checks run on the RTL only. Both targets pass on the
reduced netlist of section 13.2. On a copy of that netlist whose
``o_qactive`` is driven from an undriven net, the X check fails at every
one of its 65 samples.

13.6 Power
----------

``make power`` estimates the idle power and the energy per request of the
synthesized netlist of the reduced build. The simulator runs the reduced
RTL through ``kh_tb`` with ``test_power_trace``, and the testbench dumps the
ports of the design from time 0 (``KH_TB_PORT_VCD``). Synthesis then reads
the netlist as it stands, runs it on each dump without delays, and reports
the internal, switching and leakage power of the registers and of the other
cells, with the libraries of section 13 and the clock of 2,780 ps. The
estimate has no clock tree, and it gives no figure per unit. The target
splits both figures by cell kind (section 13.6.1). The configuration comes
through the register block, because the netlist sees nothing but the ports.

Each dump starts at reset, so that the netlist goes through its own reset
and the links come up in it. A dump of 640 cycles and one of 320 cycles with
the same stimulus are taken for each load, and the difference of their
energies is the energy of cycles 320 to 640, after reset and link-up. The
runs are listed below.

==============  ======  =====================================================
Run             Cycles  Stimulus
==============  ======  =====================================================
``idle``        640     Links up, no request
``idle_half``   320     The same
``load``        640     The mixed trace of ``test_sf_activity`` at one new
                        request in four cycles, from the links coming up
``load_half``   320     The same
``load_short``  624     The same
==============  ======  =====================================================

The idle power is the energy of the second half of the idle run over its
time. The energy per request is the energy of the second half of the loaded
run less that of the idle run, over the requests completed in that half.
Synthesis runs a netlist on fewer clocks of a dump the larger the netlist,
without saying how many. Of the reduced netlist it ran between 640 and 768,
so the dumps are kept short. An estimate of ``load_short`` equal to that of
``load`` would show that the end of the dump was not read, and the target
fails then. It also fails on a missing report, a line that it cannot read,
a figure of zero, or a loaded half that draws no more than the idle one.
The checks of the split are given in section 13.6.1.

The figures below were measured by ``make power`` on four RTL versions:
the previous release, the RTL with the link gates and write-once data
buffers of section 10 but before the tracker enable and data-path changes
of section 13.3, release 1.1, and the RTL with the RAM clock gates and the
line buffers' send gate of section 10 (RAM gates). Power is that of cycles
320 to 640.

=====================================  ========  ========  ========  =========
Figure                                 1.0       Links     1.1       RAM gates
=====================================  ========  ========  ========  =========
Idle power (mW)                        30.14     30.20     30.23     6.92
Loaded power (mW)                      57.13     44.05     44.06     15.60
Added by the load, registers (mW)      14.72     5.23      5.21      5.21
Added by the load, other cells (mW)    12.28     8.62      8.62      3.46
Leakage, over the whole dump (mW)      4.62      4.62      4.63      4.63
Requests completed                     75        75        75        75
Energy per request, registers (pJ)     174.6     62.1      61.8      61.8
Energy per request, other cells (pJ)   145.6     102.3     102.2     41.0
Energy per request (pJ)                320.2     164.3     164.1     102.9
=====================================  ========  ========  ========  =========

These figures were taken before the split of section 13.6.1. Their rows of
registers and other cells are the two rows of the synthesis report, each
with its own leakage.

Nearly all of the saving is in the link registers. Under load the shared
egress gate had been open in almost every cycle and clocked some 37,000
register bits, and the data receive buffers rewrote up to two flits at each
pop. The entry enables of the tracker now also run while an entry asks and
is not granted, which adds about 3% to the tracker's enable cycles per
request on the mixed trace (``CNT_CG_TRK`` per ``CNT_REQ`` from 7.39 to
7.63, ``test_sf_activity``) and 25% under the read bandwidth load (5.34 to
6.65, ``test_bandwidth``), and did not move the estimate.

Up to release 1.1 most of the idle power (23.22 of 30.23 mW, section
13.6.1) was the internal power that the macro models charge at every edge
of their clock pins, which were on the free clock. Behind their own gates
the macros are clocked only in cycles that may access them, which takes
23.3 mW off the idle power and 61 pJ off the energy per request. The energy
per request carries the limits of a short run. About 75 requests complete
in the measured half, and the snoop filter and the caches start empty, so
nearly every coherent read misses.

The full build is not measured. Its snoop filter initializes 512 sets after
reset before the RN-Fs can connect, at cycle 518 in the testbench, and
synthesis runs its netlist on fewer than 1,152 clocks of a dump. The
estimates of an idle dump of 2,048 cycles (``make power POWER_CFG=full``
with ``POWER_CYCLES=2048``) whole and cut at 1,152 cycles were equal, so a
measured half would start before the links are up.

13.6.1 Split by cell kind
~~~~~~~~~~~~~~~~~~~~~~~~~

Synthesis reports the flip-flops as registers and counts the macros and the
clock gates among the other cells. Each dump but that of ``load_short`` is
therefore estimated three times on the same netlist: with the libraries of
section 13, with copies of the three macro libraries whose cells carry no
internal or leakage power, and with a copy of the sequential library whose
``ICG*`` cells carry none. ``syn/liberty_no_power.py`` writes the copies
into the build folder. They keep the timing, functions and pin
capacitances, so the netlist runs and loads its nets as before, and the
other cells' internal and leakage power drop by exactly that of the macros
or of the clock gates. The groups are listed below. Each is taken over the
same second half as the totals, and the groups add up to the total.

===========  ===============================================================
Group        Contents
===========  ===============================================================
Macros       Internal power of the ``fakeram7_*`` and ``fakeregfile_*``
             instances
Registers    Internal and switching power of the flip-flops
Clock gates  Internal power of the ``ICG*`` instances
Other cells  The rest of the internal and switching power, including the
             switching of the nets that macros and clock gates drive
Leakage      Leakage of every cell, the macros and clock gates included
===========  ===============================================================

The leakage depends on the cells' states, so the load moves it slightly,
and the split of the added power and of the energy per request carries that
change in its leakage row. Beyond the checks of section 13.6, the target
fails in the cases listed below.

==========================================  ==================================
Case                                        Meaning
==========================================  ==================================
A report lacks the row of registers, other  The report cannot be split
cells or total, or a total is not the sum
of its rows
The register row or a switching figure      The three estimates of one dump
differs between the estimates of a dump     did not run alike
No drop in internal or leakage power with   A group that must be above zero
the macros' or clock gates' power taken     is zero
out, while the netlist holds such
instances
Any drop without such instances             Power was taken out of cells that
                                            are not in the group
Registers, other cells or leakage of zero   A group that must be above zero
or below                                    is missing
==========================================  ==================================

The split below was measured by ``make power`` on the reduced netlist of
release 1.1 (section 13.2, with 28 macros and 237 clock gates), on that
of the RAM gates alone (260 clock gates), on that of release 1.2 (282
clock gates), on that of release 1.3 and on that of this release (282 clock
gates each), over cycles 320 to 640 with 75 requests completed. The totals
are those of the table in section 13.6. In release
1.1 the macros drew most of the idle power and, with the registers, most
of the energy per request. Behind the RAM gates they draw no idle power
beyond their leakage, and leakage is two thirds of what is left. The clock
gates draw almost nothing in any. Of the idle leakage, 3.61 mW is that
of the macros in each. The register block's gates of release 1.2 take the
registers' idle power from 0.52 to 0.06 mW. The energy per request rose
by 3.0 pJ from the RAM gates alone, in the registers and other cells, and
this was not traced further. Release 1.3 moved no figure by more than
0.7 pJ or 0.03 mW. This release adds 6.9 pJ per request in the registers,
those of the held DAT credits and the copies kept for timing (section
13.3), and 1.4 pJ in other cells.

========================================  ========  =========  ========  ========  ========
Figure                                    1.1       RAM gates  1.2       1.3       1.4
========================================  ========  =========  ========  ========  ========
Idle power, macros (mW)                   23.22     0.00       0.00      0.00      0.00
Idle power, registers (mW)                0.54      0.52       0.06      0.06      0.06
Idle power, clock gates (mW)              0.03      0.03       0.03      0.03      0.03
Idle power, other cells (mW)              1.82      1.74       1.77      1.74      1.79
Idle power, leakage (mW)                  4.63      4.63       4.62      4.63      4.66
Idle power (mW)                           30.23     6.92       6.48      6.46      6.54
Added by the load, macros (mW)            6.34      1.16       1.16      1.16      1.15
Added by the load, registers (mW)         5.21      5.22       5.35      5.39      5.98
Added by the load, clock gates (mW)       0.00      0.01       0.01      0.01      0.01
Added by the load, other cells (mW)       2.27      2.30       2.42      2.41      2.58
Added by the load, leakage (mW)           -0.01     -0.01      -0.01     -0.01     -0.01
Added by the load (mW)                    13.83     8.67       8.93      8.96      9.71
Energy per request, macros (pJ)           75.2      13.7       13.7      13.7      13.7
Energy per request, registers (pJ)        61.9      61.9       63.4      64.0      70.9
Energy per request, clock gates (pJ)      0.1       0.1        0.1       0.1       0.1
Energy per request, other cells (pJ)      27.0      27.3       28.7      28.6      30.6
Energy per request, leakage (pJ)          -0.1      -0.1       -0.1      -0.1      -0.1
Energy per request (pJ)                   164.1     102.9      105.9     106.3     115.2
========================================  ========  =========  ========  ========  ========
