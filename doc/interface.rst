.. ============================================================================
.. interface.rst  Kashan-HNF ports, flows and registers
.. ============================================================================

======================================
Kashan-HNF Interface Specification
======================================

1 Design
========

Kashan-HNF (``kh_hnf``) is the home node and point of coherence for eight
caching request nodes (RN-F), four I/O-coherent request nodes (RN-I) and two
memory-side slave nodes (SN-F). It keeps an inclusive snoop filter (SF) over
the RN-F caches, serializes every request per 64-byte line in a tracker, and
reaches memory through the two SN-F ports. The message flows follow AMBA CHI.
The flit layouts and opcode codes are the project's own and carry no CHI
encoding.

This document is the reference for the testbench and the transaction-level
model. It states everything that can be seen at the ports and the registers.
Where the RTL and the model disagree, this specification decides which one is
fixed. Internal structure is described in the microarchitecture document.

The block runs on one clock, ``i_clk``, with one synchronous active-low reset,
``i_rst_n``. Every input is sampled and every output is driven on the rising
edge of ``i_clk``, with one exception. While the node is stopping or
quiesced, ``o_qactive`` also follows ``i_rn_rxlinkactivereq``,
``i_sn_rxlinkactivereq``, ``i_rnf_syscoreq`` and ``i_psel`` without a clock
edge, because the clock may be stopped then (section 9.4). No other output
follows an input without a clock edge. ``i_qreqn`` is the only asynchronous
input and passes through a two-stage synchronizer.

1.1 Configuration
-----------------

The full build is the product. The reduced build, selected with the macro
``KH_CFG_REDUCED``, is the one laid out. The sizes that differ are given in
the table below. Every other size is the same in both.

===============================  ====================  ====================
Parameter                        Full                  Reduced
===============================  ====================  ====================
Tracker entries (``NUM_TRK``)    64                    16
SF entries (``SF_ENTRIES``)      32,768                4,096
SF sets / rows per bank          2,048 / 512           256 / 64
SF tag width (``SF_TAG_W``)      27                    30
Contexts (``NUM_CTX``)           80                    32
===============================  ====================  ====================

The sizes common to both builds follow.

===============================================  ==================================================
Parameter                                        Value
===============================================  ==================================================
RN-F / RN-I / SN-F ports                         8 / 4 / 2
SF ways, banks, macros per bank                  16, 4, 4
Victim buffer entries (``NUM_VB``)               16
Line buffers (``NUM_DBUF``)                      32
Outstanding reads and writes per SN-F port       32
Physical address (``PA_W``)                      44 bits
Line size                                        64 bytes, two beats
Data beat (``DATA_W``)                           256 bits
Credits granted per receive channel              3 on RN REQ and DAT, 4 on the others (section 4.1)
Credits accepted per transmit channel            15 (``LINK_CREDITS_MAX``)
===============================================  ==================================================

1.2 Node IDs and contexts
-------------------------

Node IDs are fixed by port. RN port ``n`` is node ``n`` (RN-F 0 to 7, RN-I
8 to 11), the home node is node 12 (``NODE_HN``) and SN-F port ``k`` is node
``13 + k``. A flit's source is the port it arrived on. Every flit the home
node sends carries ``src_id`` 12, except a direct cache transfer, which is
passed on unchanged (section 6.8).

A context is a tracker entry (0 to ``NUM_TRK - 1``) or a victim-buffer entry
(``NUM_TRK + v``). The context, zero-extended to eight bits, is the DBID that
the home node gives a requester and the TxnID of every snoop it sends. Snoops
with a TxnID of ``NUM_TRK`` or more belong to back-invalidations.

The SN-F port of a line is line-address bit 0 XOR bit 8, that is address bit
6 XOR bit 14. The SF bank of a line is address bits [7:6].

2 Ports
=======

All ports are listed in the table below. An RN port array is indexed by RN
port number (0 to 11), an RN-F array by RN-F number and an SN array by SN-F
port. A flit bus is a packed array of packed flit structs, so port ``n`` of a
bus of flit width ``W`` occupies bits ``[n*W +: W]``. The flit widths are 90
(REQ), 37 (RSP), 66 (SNP) and 329 (DAT).

.. list-table::
   :header-rows: 1
   :widths: 30 6 10 54

   * - Name
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 360 MHz nominal
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_rn_rxlinkactivereq``
     - in
     - 12
     - RN transmit link request (home-node receive link)
   * - ``o_rn_rxlinkactiveack``
     - out
     - 12
     - Home-node receive link acknowledge
   * - ``o_rn_txlinkactivereq``
     - out
     - 12
     - Home-node transmit link request
   * - ``i_rn_txlinkactiveack``
     - in
     - 12
     - RN receive link acknowledge
   * - ``i_rn_rxreq_flitv``
     - in
     - 12
     - REQ flit valid from the RN
   * - ``i_rn_rxreq_flit``
     - in
     - 12 x 90
     - REQ flit (``kh_req_flit_t``)
   * - ``o_rn_rxreq_lcrdv``
     - out
     - 12
     - REQ link credit to the RN
   * - ``i_rn_rxrsp_flitv``
     - in
     - 12
     - RSP flit valid from the RN
   * - ``i_rn_rxrsp_flit``
     - in
     - 12 x 37
     - RSP flit (``kh_rsp_flit_t``)
   * - ``o_rn_rxrsp_lcrdv``
     - out
     - 12
     - RSP link credit to the RN
   * - ``i_rn_rxdat_flitv``
     - in
     - 12
     - DAT flit valid from the RN
   * - ``i_rn_rxdat_flit``
     - in
     - 12 x 329
     - DAT flit (``kh_dat_flit_t``)
   * - ``o_rn_rxdat_lcrdv``
     - out
     - 12
     - DAT link credit to the RN
   * - ``o_rn_txrsp_flitv``
     - out
     - 12
     - RSP flit valid to the RN
   * - ``o_rn_txrsp_flit``
     - out
     - 12 x 37
     - RSP flit
   * - ``i_rn_txrsp_lcrdv``
     - in
     - 12
     - RSP link credit from the RN
   * - ``o_rn_txdat_flitv``
     - out
     - 12
     - DAT flit valid to the RN
   * - ``o_rn_txdat_flit``
     - out
     - 12 x 329
     - DAT flit
   * - ``i_rn_txdat_lcrdv``
     - in
     - 12
     - DAT link credit from the RN
   * - ``o_rnf_txsnp_flitv``
     - out
     - 8
     - SNP flit valid to the RN-F
   * - ``o_rnf_txsnp_flit``
     - out
     - 8 x 66
     - SNP flit (``kh_snp_flit_t``)
   * - ``i_rnf_txsnp_lcrdv``
     - in
     - 8
     - SNP link credit from the RN-F
   * - ``i_rnf_syscoreq``
     - in
     - 8
     - Coherency connect request (SYSCOREQ)
   * - ``o_rnf_syscoack``
     - out
     - 8
     - Coherency connect acknowledge (SYSCOACK)
   * - ``o_sn_txlinkactivereq``
     - out
     - 2
     - Home-node transmit link request to the SN-F
   * - ``i_sn_txlinkactiveack``
     - in
     - 2
     - SN-F receive link acknowledge
   * - ``i_sn_rxlinkactivereq``
     - in
     - 2
     - SN-F transmit link request
   * - ``o_sn_rxlinkactiveack``
     - out
     - 2
     - Home-node receive link acknowledge
   * - ``o_sn_txreq_flitv``
     - out
     - 2
     - REQ flit valid to the SN-F
   * - ``o_sn_txreq_flit``
     - out
     - 2 x 90
     - REQ flit
   * - ``i_sn_txreq_lcrdv``
     - in
     - 2
     - REQ link credit from the SN-F
   * - ``o_sn_txdat_flitv``
     - out
     - 2
     - DAT flit valid to the SN-F
   * - ``o_sn_txdat_flit``
     - out
     - 2 x 329
     - DAT flit
   * - ``i_sn_txdat_lcrdv``
     - in
     - 2
     - DAT link credit from the SN-F
   * - ``i_sn_rxrsp_flitv``
     - in
     - 2
     - RSP flit valid from the SN-F
   * - ``i_sn_rxrsp_flit``
     - in
     - 2 x 37
     - RSP flit
   * - ``o_sn_rxrsp_lcrdv``
     - out
     - 2
     - RSP link credit to the SN-F
   * - ``i_sn_rxdat_flitv``
     - in
     - 2
     - DAT flit valid from the SN-F
   * - ``i_sn_rxdat_flit``
     - in
     - 2 x 329
     - DAT flit
   * - ``o_sn_rxdat_lcrdv``
     - out
     - 2
     - DAT link credit to the SN-F
   * - ``i_psel``
     - in
     - 1
     - APB select
   * - ``i_penable``
     - in
     - 1
     - APB enable
   * - ``i_pwrite``
     - in
     - 1
     - APB write
   * - ``i_paddr``
     - in
     - 12
     - APB byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB write data
   * - ``i_pstrb``
     - in
     - 4
     - APB write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB read data
   * - ``o_pready``
     - out
     - 1
     - APB ready
   * - ``o_pslverr``
     - out
     - 1
     - APB error
   * - ``o_irq``
     - out
     - 1
     - Interrupt, active high, level
   * - ``i_qreqn``
     - in
     - 1
     - Q-Channel quiesce request, active low, asynchronous
   * - ``o_qacceptn``
     - out
     - 1
     - Q-Channel accept, active low
   * - ``o_qdeny``
     - out
     - 1
     - Q-Channel deny
   * - ``o_qactive``
     - out
     - 1
     - Q-Channel activity, combinational from the wake inputs while
       stopping or quiesced (section 9.4)
   * - ``o_sf_macro_retain``
     - out
     - 4
     - Retention control of each SF macro, bit ``m`` for macro ``m`` of
       every bank (section 9.2)
   * - ``o_sf_macro_off``
     - out
     - 4
     - Power-switch control of each SF macro, high for off, bit ``m`` for
       macro ``m`` of every bank (section 9.2)

The channels of each port type are summarized below. RN-I ports have no SNP
channel and no SYSCOREQ/SYSCOACK pair.

========  ===========================  ===========================
Port      Into the home node           Out of the home node
========  ===========================  ===========================
RN-F      REQ, RSP, DAT                RSP, SNP, DAT
RN-I      REQ, RSP, DAT                RSP, DAT
SN-F      RSP, DAT                     REQ, DAT
========  ===========================  ===========================

3 Flits
=======

Every flit is a packed struct declared in ``kh_pkg``, and the field order
below is its declaration order, most significant field first. A field that a
message does not use is sent as zero and ignored on receipt. Code 0 of every
opcode field is the link-credit return flit (section 4.3), which carries no
transaction.

3.1 REQ flit
------------

The REQ flit is 90 bits wide, laid out as follows.

===================  ========  =====  ==================================================
Field                Bits      Width  Meaning
===================  ========  =====  ==================================================
``qos``              [89:86]   4      QoS value, 15 highest
``src_id``           [85:82]   4      Source node ID
``txn_id``           [81:74]   8      Requester's transaction ID
``opcode``           [73:69]   5      ``kh_req_op_e``
``amo_op``           [68:66]   3      ``kh_amo_op_e``, AtomicStore and AtomicLoad only
``addr``             [65:22]   44     Byte address
``size``             [21:19]   3      Transfer size, 2\ :sup:`size` bytes
``snoopable``        [18]      1      1 for coherent memory
``mem_attr``         [17:14]   4      Memory attributes, carried but not interpreted
``exp_comp_ack``     [13]      1      Requester will send CompAck
``allow_retry``      [12]      1      Request may be answered with RetryAck
``pcrd_type``        [11:10]   2      Protocol credit class of a credited resend
``excl``             [9]       1      Exclusive access
``lp_id``            [8:6]     3      Logical processor within the RN-F
``order``            [5]       1      Ordered request (RN-I)
``stream_id``        [4:1]     4      Ordered stream (RN-I)
``endian``           [0]       1      Atomic operand byte order, 0 little, 1 big
===================  ========  =====  ==================================================

The request opcodes (``kh_req_op_e``) are listed below.

=====  ===============================  =====  ===============================
Code   Opcode                           Code   Opcode
=====  ===============================  =====  ===============================
0      ``REQ_LCRD_RETURN``              12     ``REQ_WRITE_NO_SNP_FULL``
1      ``REQ_READ_NO_SNP``              13     ``REQ_WRITE_NO_SNP_PTL``
2      ``REQ_READ_ONCE``                14     ``REQ_WRITE_UNIQUE_FULL``
3      ``REQ_READ_CLEAN``               15     ``REQ_WRITE_UNIQUE_PTL``
4      ``REQ_READ_SHARED``              16     ``REQ_CLEAN_SHARED``
5      ``REQ_READ_NOT_SHARED_DIRTY``    17     ``REQ_CLEAN_INVALID``
6      ``REQ_READ_UNIQUE``              18     ``REQ_MAKE_INVALID``
7      ``REQ_CLEAN_UNIQUE``             19     ``REQ_ATOMIC_STORE``
8      ``REQ_MAKE_UNIQUE``              20     ``REQ_ATOMIC_LOAD``
9      ``REQ_EVICT``                    21     ``REQ_ATOMIC_SWAP``
10     ``REQ_WRITE_BACK_FULL``          22     ``REQ_ATOMIC_COMPARE``
11     ``REQ_WRITE_CLEAN_FULL``         23-31  Not used, rejected
=====  ===============================  =====  ===============================

The atomic operations (``kh_amo_op_e``) are listed below. The operand is an
integer of 2\ :sup:`size` bytes read in the byte order given by ``endian``.

====  ============  ==========================================
Code  Operation     New value from memory value M, operand T
====  ============  ==========================================
0     ``AMO_ADD``   M + T, modulo 2\ :sup:`8N`
1     ``AMO_CLR``   M AND NOT T
2     ``AMO_EOR``   M XOR T
3     ``AMO_SET``   M OR T
4     ``AMO_SMAX``  larger of M and T, signed
5     ``AMO_SMIN``  smaller of M and T, signed
6     ``AMO_UMAX``  larger of M and T, unsigned
7     ``AMO_UMIN``  smaller of M and T, unsigned
====  ============  ==========================================

3.2 RSP flit
------------

The RSP flit is 37 bits wide, laid out as follows.

===============  ========  =====  =========================================
Field            Bits      Width  Meaning
===============  ========  =====  =========================================
``src_id``       [36:33]   4      Source node ID
``tgt_id``       [32:29]   4      Target node ID
``txn_id``       [28:21]   8      Transaction ID
``opcode``       [20:17]   4      ``kh_rsp_op_e``
``dbid``         [16:9]    8      Data buffer ID given by the sender
``resp``         [8:6]     3      ``pass_dirty`` [8], cache ``state`` [7:6]
``fwd_state``    [5:4]     2      State given to the requester by a forward
``resp_err``     [3:2]     2      ``kh_resp_err_e``
``pcrd_type``    [1:0]     2      Protocol credit class
===============  ========  =====  =========================================

The response opcodes (``kh_rsp_op_e``) and their senders are listed below.

====  ==========================  ==========================================
Code  Opcode                      Sent by
====  ==========================  ==========================================
0     ``RSP_LCRD_RETURN``         Any transmitter in DEACTIVATE
1     ``RSP_COMP_ACK``            RN to the home node
2     ``RSP_SNP_RESP``            RN-F to the home node
3     ``RSP_SNP_RESP_FWDED``      RN-F to the home node
4     ``RSP_RETRY_ACK``           Home node to an RN
5     ``RSP_COMP``                Home node to an RN, SN-F to the home node
6     ``RSP_DBID_RESP``           Home node to an RN, SN-F to the home node
7     ``RSP_COMP_DBID_RESP``      Home node to an RN, SN-F to the home node
8     ``RSP_PCRD_GRANT``          Home node to an RN
9     ``RSP_READ_RECEIPT``        Home node to an RN-I
====  ==========================  ==========================================

3.3 SNP flit
------------

The SNP flit is 66 bits wide, laid out as follows. The address is a line
address, address bits [43:6].

================  ========  =====  ===========================================
Field             Bits      Width  Meaning
================  ========  =====  ===========================================
``src_id``        [65:62]   4      Always 12
``txn_id``        [61:54]   8      Context of the snoop
``opcode``        [53:50]   4      ``kh_snp_op_e``
``addr``          [49:12]   38     Line address
``fwd_nid``       [11:8]    4      Requester for a forwarding snoop, else 0
``fwd_txn_id``    [7:0]     8      Requester's TxnID for a forwarding snoop
================  ========  =====  ===========================================

The snoop opcodes (``kh_snp_op_e``) are listed below. ``SNP_CLEAN`` and
``SNP_SHARED`` are defined but never sent by the home node.

====  ===============================  ====  ===============================
Code  Opcode                           Code  Opcode
====  ===============================  ====  ===============================
0     ``SNP_LCRD_RETURN``              6     ``SNP_CLEAN_SHARED``
1     ``SNP_ONCE``                     7     ``SNP_CLEAN_INVALID``
2     ``SNP_CLEAN``                    8     ``SNP_MAKE_INVALID``
3     ``SNP_SHARED``                   9     ``SNP_ONCE_FWD``
4     ``SNP_NOT_SHARED_DIRTY``         10    ``SNP_NOT_SHARED_DIRTY_FWD``
5     ``SNP_UNIQUE``                   11    ``SNP_UNIQUE_FWD``
====  ===============================  ====  ===============================

3.4 DAT flit
------------

The DAT flit is 329 bits wide and carries one 32-byte beat, laid out as
follows. Byte ``i`` of the beat is ``data[8*i +: 8]`` and covers line byte
``32*data_id + i``. Poison bit ``j`` covers ``data[64*j +: 64]``.

===============  ==========  =====  ==========================================
Field            Bits        Width  Meaning
===============  ==========  =====  ==========================================
``src_id``       [328:325]   4      Source node ID
``tgt_id``       [324:321]   4      Target node ID
``txn_id``       [320:313]   8      Transaction ID
``opcode``       [312:310]   3      ``kh_dat_op_e``
``home_nid``     [309:306]   4      Home node of the transaction (12)
``dbid``         [305:298]   8      Context, on data sent to a requester
``resp``         [297:295]   3      ``pass_dirty`` [297], ``state`` [296:295]
``resp_err``     [294:293]   2      ``kh_resp_err_e``
``data_id``      [292]       1      Beat number, 0 for line bytes 0 to 31
``be``           [291:260]   32     Byte enables
``data``         [259:4]     256    Beat data
``poison``       [3:0]       4      Poison, one bit per 64 data bits
===============  ==========  =====  ==========================================

The data opcodes (``kh_dat_op_e``) are listed below.

====  ================================  ===================================
Code  Opcode                            Sent by
====  ================================  ===================================
0     ``DAT_LCRD_RETURN``               Any transmitter in DEACTIVATE
1     ``DAT_COMP_DATA``                 Home node to an RN, SN-F to the
                                        home node, RN-F owner (forward)
2     ``DAT_SNP_RESP_DATA``             RN-F to the home node
3     ``DAT_SNP_RESP_DATA_FWDED``       RN-F to the home node
4     ``DAT_CB_WR_DATA``                RN-F to the home node
5     ``DAT_NCB_WR_DATA``               RN to the home node, home node to
                                        the SN-F
====  ================================  ===================================

3.5 Field encodings
-------------------

The cache state, error and link state encodings are listed below.

====  ===================  ==================  =====================
Code  ``kh_cstate_e``      ``kh_resp_err_e``   ``kh_link_state_e``
====  ===================  ==================  =====================
0     ``CS_I``             ``ERR_OK``          ``LINK_STOP``
1     ``CS_SC``            ``ERR_EXOK``        ``LINK_ACTIVATE``
2     ``CS_UC``            ``ERR_DERR``        ``LINK_RUN``
3     ``CS_UD``            ``ERR_NDERR``       ``LINK_DEACTIVATE``
====  ===================  ==================  =====================

The RN-F cache states are I, SC, UC and UD only. No flow gives an RN-F a
shared-dirty or partial-dirty line. The protocol credit class in
``pcrd_type`` is 1 for the high class and 0 for the low class. Values 2 and 3
are never granted.

3.6 Data rules
--------------

Every data transfer, in either direction and on every port, is a whole line
in exactly two DAT flits, one with ``data_id`` 0 and one with ``data_id`` 1.
This holds for partial writes and atomics as well, whose bytes outside the
transfer are sent with ``be`` clear. The two beats may arrive in either order,
and both beats of one transfer carry the same ``opcode``, ``txn_id``,
``resp`` and ``dbid``. ``resp_err`` may differ between beats and the worse of
the two applies.

Read data sent by the home node (``DAT_COMP_DATA``) carries the whole line.
Its ``be`` field is not defined and must be ignored. Write data from an RN
and every DAT flit sent to an SN-F carry a ``be`` bit per valid byte. Data of
a full-line write (WriteBackFull, WriteCleanFull, WriteNoSnpFull,
WriteUniqueFull, and snoop data) must have every ``be`` bit set.

Poison travels with the data it covers. A 64-bit chunk that is poisoned on
arrival stays poisoned wherever its bytes go, until every byte of the chunk
is overwritten by unpoisoned data in a merge. Data that arrives with
``resp_err`` DERR poisons every 64-bit chunk it contributes to.

4 Links
=======

4.1 Credited flow control
-------------------------

Every channel is credited. The receiver gives one credit by driving its
``lcrdv`` high for one cycle. A credit received in cycle ``t`` may be used
from cycle ``t + 1``, and each cycle with ``flitv`` high spends one credit.
At most one credit and one flit move per channel per cycle.

The home node grants the credits listed below on each receive channel, and
grants a credit again once the flit that spent it has been passed on. No
flit is ever dropped for lack of space.

=====================  =======
Receive channel        Credits
=====================  =======
RN REQ                 3
RN RSP                 4
RN DAT                 3
SN-F RSP               4
SN-F DAT               4
=====================  =======

The home node accepts up to 15 credits per transmit channel. A partner
must never hold more than 15 credits outstanding on one channel, and a
sixteenth is ignored.

A flit that arrives on a channel whose transmitter holds no credit is
dropped and logged as ``EVT_ERR_NO_CREDIT``. A flit whose ``src_id`` differs
from the node ID of its port is logged as ``EVT_ERR_SRC_ID`` and is used as
if it came from that port. ``tgt_id`` is ignored on inbound flits, except on
a ``DAT_COMP_DATA`` from an RN-F, which is forwarded or dropped by it
(section 6.8).

RN ports must grant at least two DAT credits, and accept read data and return
DAT credits without depending on any other channel. Each RN DAT port has a
two-beat egress FIFO for the data of each SN-F port and one for data from
line buffers. A slow RN never deadlocks the home node, and section 6.1
gives its effect on other requesters.

4.2 Link state machine
----------------------

Each port has one receive link and one transmit link, each with its own
state. The receive link of a port covers all of its inbound channels, and
the transmit link all of its outbound channels. The states follow from the
request and acknowledge pair as shown below.

=====================  =======  =======  ====================================
State                  Request  Ack      Behaviour
=====================  =======  =======  ====================================
``LINK_STOP``          0        0        No credits held, no flits
``LINK_ACTIVATE``      1        0        Waiting for the receiver
``LINK_RUN``           1        1        Credits granted and flits sent
``LINK_DEACTIVATE``    0        1        Transmitter returns its credits
=====================  =======  =======  ====================================

For a receive link the partner drives the request
(``i_rn_rxlinkactivereq``, ``i_sn_rxlinkactivereq``) and the home node
drives the acknowledge. For a transmit link the home node drives the request
(``o_rn_txlinkactivereq``, ``o_sn_txlinkactivereq``) and the partner drives
the acknowledge. A request may be raised only in STOP and lowered only in
RUN. The home node raises the acknowledge of a receive link within 4 cycles
of seeing its request, and starts granting credits once the acknowledge is
high.

The home node raises every transmit link request in the first cycle after
reset and keeps it high. Only an accepted Q-Channel quiesce lowers it
(section 9.4). The partner grants credits once it has raised its
acknowledge. The home node counts credit pulses in ACTIVATE, RUN and
DEACTIVATE, and returns a credit counted in DEACTIVATE.

4.3 Deactivation and credit return
----------------------------------

A transmitter leaves RUN by lowering its request. In DEACTIVATE it may still
send flits with the credits it holds, and it returns every unused credit by
sending one link-credit return flit per credit (``flitv`` high, opcode 0).
The receiver drops return flits without logging them. It can still grant a
credit in the first DEACTIVATE cycle, which the transmitter returns like any
other, and grants none after it. It lowers its acknowledge once every credit
it granted has come back, as a flit or as a return flit, so both sides
restart from zero. A flit that uses a credit in DEACTIVATE is processed normally.

When an RN or SN-F deactivates its own transmit link, the home node keeps its
transmit link to that partner in RUN and goes on sending responses, snoops
and data. A partner must keep answering snoops and accepting responses while
any transaction with it is outstanding.

4.4 Reset
---------

A reset of the home node is a link abort. While ``i_rst_n`` is low the home
node holds the outputs below at these values, and no port accepts a
transfer.

=========================================  ===================================
Outputs                                    Value in reset
=========================================  ===================================
Link requests and acknowledges             0
``lcrdv`` of every receive channel         0
``flitv`` of every transmit channel        0
``o_rnf_syscoack``                         0
``o_pready``, ``o_pslverr``, ``o_prdata``  0
``o_irq``                                  0
``o_qacceptn``                             1
``o_qdeny``, ``o_qactive``                 0
``o_sf_macro_retain``, ``o_sf_macro_off``  0
=========================================  ===================================

Flits, credit pulses and APB accesses presented while ``i_rst_n`` is low are
ignored, and an APB access in progress when reset is asserted is abandoned.
Reset needs to be held low for only one rising edge of ``i_clk``, and may be
asserted in any cycle, including in the middle of traffic. The exception is
a reset taken while an SF macro may be in retention or off, which includes
power-up. The SF macros then power up at the first reset edge and are
written from the first cycle after reset, so ``i_rst_n`` must be held low
for at least ``SF_MACRO_WAKE`` (64) rising edges (section 9.2). After power-up,
that edge must follow a low phase of ``i_clk``, because the clock gates take
their enable while the clock is low.

A partner that sees the abort (every acknowledge and request from the home
node low) zeroes its credits in both directions and abandons every
transaction outstanding with the home node. Every link restarts from STOP
with zero credits. An RN-F that sees ``o_rnf_syscoack`` fall while its
``i_rnf_syscoreq`` is high must invalidate its whole cache, losing any dirty
data, and lower SYSCOREQ before it connects again. The home node has no
record of any line after a reset, because the SF is cleared. Memory contents
of a line with a write in progress at the reset are either the old or the
new value of each beat, and the testbench must treat them as unknown.

4.5 After reset
---------------

Every control register and every state machine is reset. RAM contents are
not, so the SF is swept to invalid after reset. The sweep clears the 512 rows
of every macro (64 in the reduced build) in parallel, one row per cycle, and
ends at most ``SF_ROWS + 32`` cycles after the first cycle out of reset
(544 cycles, or 96 in the reduced build).

In the first cycle after reset every port behaves as specified. Links can be
activated and credits are granted during the sweep. Requests are held in
their ingress FIFOs, never lost, and retried only where the low class has no
room (section 5.3). They are admitted once the sweep has finished. Responses and data have no transaction to match at that time.
An APB access in the first cycle after reset completes normally. SYSCOACK is
not raised before the sweep has finished.

5 Requests and admission
========================

5.1 Accepted requests
---------------------

The table below gives, per opcode, the ports it may come from, the value
``snoopable`` must have, the legal sizes, whether CompAck is required and
the admission lane. A partial request (size below 6) must have its address
aligned to 2\ :sup:`size` bytes. A full-line request must have size 6 and a
64-byte aligned address.

.. list-table::
   :header-rows: 1
   :widths: 34 10 10 14 14 8

   * - Opcode
     - Ports
     - Snoopable
     - Sizes
     - CompAck
     - Lane
   * - ReadNoSnp
     - RN-F, RN-I
     - 0
     - 0 to 6
     - optional
     - 0
   * - ReadOnce
     - RN-F, RN-I
     - 1
     - 0 to 6
     - optional
     - 0
   * - ReadClean, ReadShared, ReadNotSharedDirty, ReadUnique
     - RN-F
     - 1
     - 6
     - required
     - 0
   * - CleanUnique, MakeUnique
     - RN-F
     - 1
     - 6
     - required
     - 1
   * - Evict, WriteBackFull, WriteCleanFull
     - RN-F
     - 1
     - 6
     - none
     - 1
   * - WriteNoSnpFull
     - RN-F, RN-I
     - 0
     - 6
     - none
     - 0
   * - WriteNoSnpPtl
     - RN-F, RN-I
     - 0
     - 0 to 6
     - none
     - 0
   * - WriteUniqueFull
     - RN-F, RN-I
     - 1
     - 6
     - none
     - 0
   * - WriteUniquePtl
     - RN-F, RN-I
     - 1
     - 0 to 6
     - none
     - 0
   * - CleanShared, CleanInvalid, MakeInvalid
     - RN-F, RN-I
     - 1
     - 6
     - none
     - 0
   * - AtomicStore, AtomicLoad
     - RN-F, RN-I
     - 1
     - 0 to 3
     - none
     - 0
   * - AtomicSwap
     - RN-F, RN-I
     - 1
     - 0 to 5
     - none
     - 0
   * - AtomicCompare
     - RN-F, RN-I
     - 1
     - 1 to 5
     - none
     - 0

An AtomicCompare of size ``s`` carries a compare value and a swap value of
2\ :sup:`s-1` bytes each, and its address must be aligned to 2\ :sup:`s-1`.

"Optional" CompAck means that a ReadNoSnp or ReadOnce with ``exp_comp_ack``
set is held until its CompAck arrives, and one with it clear releases after
its last data beat. ``exp_comp_ack`` is ignored on every opcode that is not
a read. A required CompAck that is missing (``exp_comp_ack`` clear) is logged
as ``EVT_ERR_NO_COMP_ACK`` and the request is completed normally without
waiting for one. The requester must then not send a CompAck.

A write request writes exactly the bytes whose ``be`` bits are set in its
data. For a partial write, ``be`` bits outside the window
[``addr``, ``addr`` + 2\ :sup:`size`) must be clear.

5.2 Bad requests
----------------

The requests below are bad and are completed at admission without a tracker
entry and without any memory access or snoop:

* an opcode not allowed for the port type, or an opcode of 23 or more,
* a ``snoopable`` value that disagrees with the table of section 5.1,
* a size outside the legal range or a misaligned address,
* a request with ``allow_retry`` clear that does not use a granted protocol
  credit of its ``pcrd_type`` (logged as ``EVT_ERR_NO_PCRD``).

A bad request receives one RSP flit, ``RSP_COMP`` with ``resp_err`` NDERR,
the request's ``txn_id``, ``dbid`` 0 and ``resp`` 0. The first three kinds
are logged as ``EVT_ERR_BAD_REQ``. The requester sends no data for a bad
write and no CompAck for any bad request, and accepts the Comp in place of
CompData for a bad read. A REQ flit with opcode 0 is a credit return, not a
bad request.

5.3 QoS classes
---------------

A request is in the high class when its ``qos`` is at least
``QOS_HIGH_MIN`` (reset 8) in the cycle its REQ flit is valid at the port,
and in the low class otherwise. A credited resend takes its class from
``pcrd_type``, whatever its ``qos``. The class does not change while the
request waits in its ingress queue, and a RetryAck carries that class.

The low class may hold at most ``NUM_TRK - HIGH_RESERVE`` tracker entries
(reset reserve 4), counting both allocated entries and entries reserved for
low-class credits. The high class may use any free entry. Among the requests
presented in a cycle, high is served before low and ports within a class are
served round-robin. Every ``LOW_GRANT_PERIOD``-th freed entry (reset 4) is
given to a waiting or owed low-class request when one exists, so the low
class is never starved by sustained high-class traffic. Each lane allocates
at most one entry per cycle.

5.4 Retry and protocol credits
------------------------------

A request with ``allow_retry`` set that cannot be given an entry receives
``RSP_RETRY_ACK`` with its ``txn_id`` and ``pcrd_type`` set to its class, and
the port is then owed one credit of that class. RetryAck is issued by its own
picker and never takes an allocation slot. Whether a given request is retried
depends on the timing of other traffic, and the testbench must accept either
outcome for any request that arrives while the tracker is busy. A request
that arrives while the tracker is empty and no credit is owed is never
retried, unless it is in the low class and the low class has no room.

When a class is owed credits and an entry is free or closing, the entry is
reserved for that class and ``RSP_PCRD_GRANT`` (``txn_id`` 0, ``pcrd_type``
the class) is sent to the next owed port of that class, round-robin over
ports. A port whose RSP queue cannot take the grant in that cycle is passed
over. An entry is closing when every flit to its requester has left the
home node and only the requester's CompAck is awaited. A port
receives at most as many grants of a class as it received RetryAcks of that
class. The RN resends a request of that class with ``allow_retry`` clear and
``pcrd_type`` equal to the class. The credit belongs to the port and class,
not to the retried transaction, so the RN may spend it on any request of
that class. A credited resend takes the reserved entry and is never retried.
When the reserved entry has not yet freed, the resend waits at the head of
its REQ ingress queue, and the port's later requests wait behind it, until
an entry frees. The wait is bounded by the longest CompAck delay among the
requesters holding closing entries, and no bound is checked by the home node
because that delay belongs to the requesters. Fresh requests take only free
entries that no credit claims. An RN must eventually spend every credit it
is granted, because the entry stays reserved until it does.

A retried request has no effect. Its place in the order of its line is taken
when it is resent and allocated.

5.5 Serialization
-----------------

The tracker serializes requests per 64-byte line. At most one transaction is
active on a line at a time, whether a request or a back-invalidation, and
requests to a line become active in the order they were allocated. Every
opcode takes part, including non-snoopable ReadNoSnp and WriteNoSnp. When
both lanes allocate requests to the same line in one cycle, the lane 0
request is the older. Allocation order across ports within a cycle, and
across cycles for requests arriving on different ports, is not otherwise
specified.

A transaction stays active until it releases. It releases when all of the
following hold: its completion has been sent, its CompAck has arrived if one
is expected, every line buffer it owns has drained, every SN-F write it
issued has received its Comp, and every snoop it sent has been answered. A
read that expects CompAck therefore holds its line until CompAck, so no snoop
for the line reaches the requester before its data or Comp. A ReadOnce
served by direct cache transfer without CompAck is the exception: its
completion is the owner's forwarded CompData, and it releases without waiting
for it (section 6.8).

Requests to different lines are not ordered with each other, except the
ordered writes of an RN-I stream (section 6.12).

6 Transaction flows
===================

6.1 Common rules
----------------

The messages of every flow use the fields below. Fields not listed are zero.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Message
     - Fields
   * - Comp, CompData, DBIDResp, CompDBIDResp, ReadReceipt to a requester
     - ``src_id`` 12, ``tgt_id`` requester, ``txn_id`` of the request,
       ``dbid`` the context. CompData also has ``home_nid`` 12, the
       resulting state in ``resp`` and the line in two beats.
   * - CompAck from a requester
     - RSP ``txn_id`` equal to the ``dbid`` of the CompData or Comp it
       acknowledges, ``tgt_id`` 12
   * - Write data from a requester
     - ``txn_id`` equal to the ``dbid`` of its DBIDResp or CompDBIDResp,
       ``tgt_id`` 12, ``DAT_CB_WR_DATA`` for WriteBackFull and
       WriteCleanFull, ``DAT_NCB_WR_DATA`` otherwise
   * - Snoop
     - ``src_id`` 12, ``txn_id`` the context, ``addr`` the line
   * - Snoop response
     - ``RSP_SNP_RESP`` or two ``DAT_SNP_RESP_DATA`` beats, ``txn_id`` of
       the snoop, ``tgt_id`` 12, the snooped node's new state and
       ``pass_dirty`` in ``resp``
   * - Request to an SN-F
     - ``src_id`` 12, ``txn_id`` a slot number (0 to 31) not in use on that
       port, ``addr`` the line with bits [5:0] zero, ``size`` 6,
       ``snoopable`` 0, ``allow_retry`` 0. A far atomic carries the
       requester's ``addr``, ``size``, ``amo_op`` and ``endian``.
       ``qos`` and ``mem_attr`` are not specified.
   * - Read data from an SN-F
     - Two ``DAT_COMP_DATA`` beats with the slot as ``txn_id``, in either
       order, with ``resp_err`` and ``poison``
   * - Write responses from an SN-F
     - ``RSP_COMP_DBID_RESP``, or ``RSP_DBID_RESP`` and ``RSP_COMP`` in
       either order, all with the slot as ``txn_id`` and the SN-F's own
       ``dbid``
   * - Write data to an SN-F
     - Two ``DAT_NCB_WR_DATA`` beats, ``tgt_id`` the SN-F node, ``txn_id``
       the SN-F's ``dbid``, ``home_nid`` 12, ``be`` set on exactly the
       bytes written, ``poison`` as section 3.6 gives for those bytes and
       clear on a chunk with no byte written

An SN-F never answers with RetryAck and never sends ReadReceipt. A slot is
reused only after its transaction has finished (both read beats received, or
the write's Comp, or a far atomic's two CompData beats, received and its data
sent).

Memory reads are always whole-line ReadNoSnp. A read that may be served from
memory issues a speculative ReadNoSnp when it is allocated, before its
lookup. Its data goes straight to the requester (direct memory transfer,
DMT) when the flow confirms it, into a line buffer when the flow needs the
line, or is discarded when a snoop supplies the line. The SN-F may therefore
see a read whose data is discarded, and may see more than one read of a line
for one request (section 8). The two DMT beats of a line reach the
requester in the order the SN-F returned them, as CompData from the home node
with the SN-F's ``resp_err`` and ``poison``, except that a beat that arrived
from the SN-F with ``resp_err`` DERR is poisoned in every chunk (section
3.6). A ``resp_err`` taken from a snoop response poisons no beat. The lines
that one SN-F port sends to one requester, by DMT or as a far atomic's
CompData, are never interleaved, because the first beat of a line waits
while that requester has another line half sent from that port.

Each flow allocates its line buffers at once, when it is active on its line:
three for an atomic and one for every other flow that needs a buffer. Four
buffers (the reserve, ``DBUF_RESERVE``) are kept for CopyBacks and
back-invalidation writes, which may also take any other free buffer. A flow
that can send line-buffer data to its requester (a read whose line passes
through a buffer, and a near AtomicLoad, AtomicSwap or AtomicCompare) takes
its buffers only together with two of that requester's DAT credits, which
are then held for that data alone. Memory data and forwarded data use only
the credits that are not held. A flow hands back its unused held credits
when it frees its buffers, and a read whose line goes to it by DMT frees its
buffer before the memory data is sent.

A flow that finds too few buffers free waits, never retried. The first flow
to wait keeps every buffer freed from then on until it fits. A flow that
sends line-buffer data loses that place while its requester has no two DAT
credits free. While a flow keeps that place, no other flow takes a buffer,
except a CopyBack or back-invalidation write while such writes hold fewer
buffers than the reserve. A flow therefore waits only for flows that held
buffers or waited before it, unless it lost its place.

The home node accepts SN-F read data whatever the DAT credits of the RN
ports, and holds in its read slot a line that the requester cannot yet take.
Once a requester has had data of one SN-F port waiting for its DAT credits
for ``SN_STARVE_CYCLES`` (16) cycles in a row, each of its DMT lines held
whole in a slot of that port can be reclaimed when another request waits for
a slot of the port. The home node then drops the line, frees the slot and
reads the line again for the flow. A read that is decided for DMT when it is
issued (a ReadNoSnp, or a read issued again after its line was dropped)
waits for its requester to have two DAT credits free before it is sent to
the SN-F. A far atomic that returns data takes its line buffers only while
no other such atomic of its requester has taken them and is still in
flight, so a requester has at most one of them past its buffer grant.

A requester that withholds its DAT credits delays no memory data and no
line-buffer data (snooped dirty data, atomic return data, merged data) sent
to other requesters, however many requesters withhold. Its own line-buffer
flows wait for its credits before they take buffers, so no line buffer waits
for it. A withholding requester's flows keep their tracker entries, so its
requests can fill the low class (section 5.3). While a requester withholds,
an RN-F read that is the only request in flight apart from that requester's,
to a line on the same SN-F port, completes within twice its unloaded latency
when its class has a free entry (from the REQ flit to the second CompData
beat, under the conditions of section 12.3). Reads served from a line buffer
are excluded from this bound, because they share the line-buffer read port
with every other sender.

A flow needs at most one data-carrying snoop response, because at most one
RN-F can hold a line in UC or UD. When a snoop response carries data, the
line is taken from it and any memory data for the line is discarded. Dirty
data passed to the home node (``pass_dirty`` set) is written to memory with
WriteNoSnpFull, and the transaction waits for that write's Comp before it
releases, unless the data is handed on to the requester as UD.

Clean snoop data (``pass_dirty`` clear) equals memory and is never written
to memory. It is used only as the line sent to the requester and as the
InitialData of a near atomic, where its poison and DERR apply as section 3.6
gives. Its poison and DERR reach memory only through a near atomic's NewData
computed from it.

6.2 Snoop filter results
------------------------

Every snoopable request looks up the SF once it is active. The flow, the
snoops and the new SF entry depend on the lookup result as given in the
table below. "Own" is the requester's presence bit and "other" means the
single U holder is not the requester. Snoop targets are the presence vector,
masked by the connected RN-Fs, without the requester. Atomics are the
exception and include the requester (section 6.10).

.. list-table::
   :header-rows: 1
   :widths: 20 13 20 30 17

   * - Request
     - SF result
     - Snoop
     - Data and completion
     - SF after
   * - ReadNoSnp
     - no lookup
     - none
     - DMT, CompData I
     - unchanged
   * - ReadOnce
     - miss, S, U own
     - none
     - DMT, CompData I
     - unchanged
   * - ReadOnce
     - U other
     - SnpOnce
     - snoop data: CompData I from it, memory written if passed dirty.
       No data: DMT, CompData I
     - unchanged
   * - ReadClean, ReadShared, ReadNotSharedDirty
     - miss, U own
     - none
     - DMT, CompData UC
     - U own
   * - same
     - S
     - none
     - DMT, CompData SC
     - S, own added
   * - same
     - U other
     - SnpNotSharedDirty
     - snoop data: CompData SC from it, memory written if passed dirty.
       No data: DMT, CompData SC
     - S, owner and own
   * - ReadUnique
     - miss, U own
     - none
     - DMT, CompData UC
     - U own
   * - ReadUnique
     - S
     - SnpCleanInvalid
     - after every response, DMT, CompData UC
     - U own
   * - ReadUnique
     - U other
     - SnpUnique
     - passed-dirty data: CompData UD with ``pass_dirty``, no memory
       write. Clean data: CompData UC from it. No data: DMT, CompData UC
     - U own
   * - CleanUnique
     - any
     - SnpCleanInvalid
     - passed-dirty data written to memory, then Comp UC
     - U own
   * - MakeUnique
     - any
     - SnpMakeInvalid
     - Comp UC
     - U own
   * - Evict
     - any
     - none
     - Comp I
     - own cleared
   * - WriteBackFull
     - any
     - none
     - CompDBIDResp. UD data with ``pass_dirty`` written to memory
     - own cleared
   * - WriteCleanFull
     - any
     - none
     - CompDBIDResp. Data with ``pass_dirty`` written to memory
     - unchanged
   * - WriteNoSnpFull, WriteNoSnpPtl
     - no lookup
     - none
     - DBIDResp, write to memory, Comp
     - unchanged
   * - WriteUniqueFull
     - any
     - SnpMakeInvalid
     - DBIDResp, WriteNoSnpFull, Comp
     - invalid
   * - WriteUniquePtl
     - any
     - SnpCleanInvalid
     - DBIDResp, merge or WriteNoSnpPtl, Comp
     - invalid
   * - CleanShared
     - any
     - SnpCleanShared
     - passed-dirty data written to memory, then Comp I
     - unchanged
   * - CleanInvalid
     - any
     - SnpCleanInvalid
     - passed-dirty data written to memory, then Comp I
     - invalid
   * - MakeInvalid
     - any
     - SnpMakeInvalid
     - Comp I
     - invalid
   * - Atomics
     - any
     - SnpUnique, requester included
     - section 6.10
     - invalid
   * - Back-invalidation
     - victim
     - SnpCleanInvalid
     - passed-dirty data written to memory
     - already replaced

A lookup that finds no entry where a snoop is listed sends no snoop. "SF
after" is decided by the lookup alone. A presence bit may outlive the copy
it covers (silent eviction, or a snoop that left the node in I), and the
testbench must accept the extra snoops this causes. The three "U other" read
rows use the forwarding snoops of section 6.8 instead, except where that
section falls back to the snoops listed here.

A lookup in a set recorded as damaged (section 11.2) that finds no entry is a
damaged-set miss. It is treated as a U hit held by every connected RN-F, and
the read rows change as follows. ReadOnce, ReadClean, ReadShared and
ReadNotSharedDirty send SnpCleanInvalid, and ReadUnique sends SnpUnique, to
every connected RN-F except the requester. Data returned by the snoop is the
line, and it is written to memory when passed dirty. The requester receives
CompData I (ReadOnce) or UC (the others) from it, or by DMT when no data
returns, except that ReadUnique receives passed-dirty data as UD without a
memory write. The SF afterwards is U own, or unchanged for ReadOnce. No
forwarding snoop is used on a damaged-set miss. The other requests behave as
in the table, with every connected RN-F (except the requester) as their
targets.

6.3 ReadNoSnp and ReadOnce
--------------------------

A ReadOnce that misses runs as follows:

1. The RN sends ReadOnce to the home node, which allocates an entry and
   issues a speculative ReadNoSnp to the SN-F of the line.
2. The lookup finds no U holder other than the requester. The flow confirms
   the read.
3. The SN-F returns two CompData beats. They are passed to the requester as
   CompData I.
4. If ``exp_comp_ack`` is set the requester sends CompAck and the entry
   releases on it. Otherwise the entry releases after the last beat.

A ReadNoSnp runs the same steps with no lookup. A ReadOnce that finds a U
holder other than the requester runs these steps:

1. The home node sends SnpOnce to the owner. The speculative read is still
   outstanding.
2. The owner answers. With data, the speculative read is cancelled and its
   data discarded, and the home node sends CompData I built from the snoop
   data. Passed-dirty data is also written to memory. Without data, the
   speculative read is confirmed and the requester receives it by DMT.
3. The entry releases as for the miss, and after the memory write's Comp if
   there was one.

6.4 ReadClean, ReadShared and ReadNotSharedDirty
------------------------------------------------

These three reads differ only in the RN-F's own use of the line, and the home
node treats them alike:

1. The RN-F sends the read with ``exp_comp_ack`` set. The home node
   allocates an entry and issues a speculative ReadNoSnp.
2. On a miss, or a U hit on the requester itself, the read is confirmed and
   the requester receives CompData UC by DMT. The SF becomes U own.
3. On an S hit, the read is confirmed and the requester receives CompData SC
   by DMT. The requester is added to the S entry.
4. On a U hit on another RN-F, the home node sends SnpNotSharedDirty to the
   owner. A data response supplies CompData SC from the line buffer, the
   speculative read is cancelled, and passed-dirty data is written to
   memory. A response without data confirms the read, and the requester
   receives CompData SC by DMT. The SF becomes S with the owner and the
   requester.
5. The requester sends CompAck. The entry releases once CompAck and any
   memory write Comp have arrived.

6.5 ReadUnique, CleanUnique and MakeUnique
------------------------------------------

ReadUnique runs these steps:

1. The RN-F sends ReadUnique with ``exp_comp_ack`` set. The home node
   allocates an entry and issues a speculative ReadNoSnp.
2. On a miss or a U hit on the requester, the read is confirmed and
   CompData UC goes to the requester by DMT.
3. On an S hit, SnpCleanInvalid goes to every other holder. Once every
   response has arrived the read is confirmed and CompData UC goes to the
   requester by DMT.
4. On a U hit on another RN-F, SnpUnique goes to the owner. Passed-dirty
   data is sent to the requester as CompData UD with ``pass_dirty`` set and
   memory is not written. Clean data is sent as CompData UC. In both cases
   the speculative read is cancelled. A response without data confirms the
   read, and CompData UC goes to the requester by DMT.
5. The requester sends CompAck and the entry releases. The SF is U own.

CleanUnique is sent from SC, or from I after the RN-F lost its copy (section
8). It runs these steps:

1. The RN-F sends CleanUnique with ``exp_comp_ack`` set.
2. SnpCleanInvalid goes to every holder other than the requester.
3. Passed-dirty data from a response is written to memory, and the home node
   waits for that write's Comp.
4. The home node sends Comp UC. The SF is U own.
5. The requester sends CompAck and the entry releases.

An RN-F whose copy was invalidated by a snoop while its CleanUnique waited
ends in I after the Comp, and must issue ReadUnique to obtain the line.

MakeUnique runs the same steps with SnpMakeInvalid, whose responses never
carry data, and with no memory write. The RN-F must then write the whole
line.

6.6 CopyBacks and Evict
-----------------------

A WriteBackFull, following AMBA CHI write and atomic flows, section 5.3.3,
runs as follows:

1. The RN-F sends WriteBackFull.
2. Once the request is active on its line, the home node sends CompDBIDResp.
   The requester's presence bit is cleared in the SF.
3. The RN-F sends two ``DAT_CB_WR_DATA`` beats whose ``resp`` is the state
   it holds when CompDBIDResp arrives. UD with ``pass_dirty`` is written to
   memory with WriteNoSnpFull. UC or SC data is not written. Data with state
   I is dropped.
4. The SN-F answers with CompDBIDResp, or DBIDResp and Comp, and the home
   node sends the two data beats.
5. The entry releases when the data has arrived and, for a memory write,
   the SN-F's Comp has arrived.

CompDBIDResp is never sent before the CopyBack is the active transaction on
its line. A WriteCleanFull runs the same steps, writes data that carries
``pass_dirty``, and leaves the SF unchanged, because the RN-F keeps its copy
clean. An Evict receives Comp I once it is active, and clears the
requester's presence bit.

6.7 WriteNoSnp and WriteUnique
------------------------------

WriteNoSnpFull and WriteNoSnpPtl, following AMBA CHI write and atomic flows,
section 5.3.1, run as follows:

1. The RN sends the write. The home node allocates an entry.
2. Once a line buffer is allocated, the home node sends DBIDResp. Comp is
   not merged with it.
3. The RN sends two ``DAT_NCB_WR_DATA`` beats.
4. Once the request is active, the home node sends WriteNoSnpFull, or
   WriteNoSnpPtl for a partial write, to the SN-F with the requester's byte
   enables.
5. The SN-F answers, and the home node sends the data.
6. After the SN-F's Comp the home node sends Comp to the requester, carrying
   the SN-F's ``resp_err``, and the entry releases.

WriteUniquePtl, following AMBA CHI write and atomic flows, section 5.3.2,
runs these steps:

1. The RN sends WriteUniquePtl. The home node allocates an entry and, once a
   buffer is allocated, sends DBIDResp.
2. Once active, the home node sends SnpCleanInvalid to every holder other
   than the requester.
3. The holders answer. A UD holder sends ``SnpRespData`` I with
   ``pass_dirty``.
4. The RN sends its data. When dirty snoop data arrived, the requester's
   bytes are merged over it and the line is written with WriteNoSnpFull.
   Otherwise clean snoop data is discarded and the home node writes the
   requester's bytes with WriteNoSnpPtl, with ``be`` set on those bytes
   alone and ``poison`` only where the requester's data is poisoned. A DERR
   on the discarded data is carried by the Comp alone (section 11.1).
5. The SN-F answers and the home node sends the data.
6. After the SN-F's Comp, the home node sends Comp and the entry releases.
   The SF entry is invalid.

WriteUniqueFull runs the same steps with SnpMakeInvalid and always writes
the requester's line with WriteNoSnpFull. An RN-F sends WriteUnique only for
a line it holds in I.

6.8 Direct cache transfer
-------------------------

A ReadOnce, ReadClean, ReadShared, ReadNotSharedDirty or ReadUnique that
finds a single U holder other than the requester, outside a damaged set,
uses direct cache transfer (DCT) and runs these steps:

1. The home node sends the forwarding snoop to the owner with ``fwd_nid``
   the requester and ``fwd_txn_id`` the request's ``txn_id``. The snoop is
   SnpOnceFwd for ReadOnce, SnpNotSharedDirtyFwd for the three shared reads
   and SnpUniqueFwd for ReadUnique. The speculative read stays outstanding.
2. An owner that forwards sends two ``DAT_COMP_DATA`` beats on its own DAT
   channel with ``tgt_id`` the requester, ``txn_id`` the request's
   ``txn_id``, ``dbid`` the snoop's ``txn_id`` and ``home_nid`` 12. The home
   node passes the beats unchanged to the requester's DAT output through a
   forward FIFO of that port, never through a line buffer.
3. The owner answers the home node with ``RSP_SNP_RESP_FWDED`` (``resp`` its
   new state, ``fwd_state`` the state it gave), or with two
   ``DAT_SNP_RESP_DATA_FWDED`` beats when it passes dirty data back. Such
   data is written to memory, and the entry waits for that write's Comp.
4. The speculative read is cancelled, and the requester sends CompAck when
   the request expects one. The entry releases once the snoop response, any
   memory write Comp and any CompAck have arrived.

The forwarded states are CompData I for SnpOnceFwd, SC for
SnpNotSharedDirtyFwd, and UC, or UD with ``pass_dirty``, for SnpUniqueFwd.
The forwarded beats carry the owner's ``resp_err`` and ``poison``, and
nothing else of the transfer reaches the requester. The SF is updated as in
the "U other" rows of section 6.2, from the lookup alone.

The forward FIFO of each RN port holds ``FWD_DEPTH`` (4) beats, and every
forwarding snoop reserves two of them for its requester when it is chosen.
A beat that leaves for the requester returns its place, and a declined
forward returns both. Forwarded beats therefore never wait at the home node
for room, and a requester that withholds its DAT credits holds up only the
forwards to itself, never the owner's DAT channel. The forward is chosen in
the cycle of the lookup result. The home node sends the non-forwarding snoop
of section 6.2 instead when, in that cycle, the requester's forward FIFO has
no room for another line, another lookup result is given the choice, waiting
snoops or line-buffer allocations are given their turn, or no line buffer is
certain to be free within the general buffers, or the requester has no two
DAT credits free (section 6.1). A forwarding snoop once chosen is always
sent, later if another snoop holds the snoop path. The egress of each RN port serves its
forward FIFO, its two DMT FIFOs and the line-buffer data in round-robin
order.

An owner may decline to forward, in particular when its line has crossed its
own CopyBack. It then answers with a response of the non-forwarding snoop of
section 7 (no Fwded opcode), and the flow continues as the "U other" row of
section 6.2 does for that response. A CopyBack that crossed a SnpUniqueFwd
or SnpNotSharedDirtyFwd later completes with data in state I, which is
dropped. A CopyBack that crossed a SnpOnceFwd carries the state the owner
still holds, and UD data is written to memory as section 6.6 gives.

An exclusive read (section 6.11) is never forwarded. Its data is sent by the
home node, which adds EXOK, so a single U owner receives the non-forwarding
snoop.

A ``DAT_COMP_DATA`` beat from an RN-F with an RN port as ``tgt_id`` is passed
on only when it belongs to an outstanding forward: a forwarding snoop sent to
that RN-F with ``fwd_nid`` equal to the beat's ``tgt_id`` and ``fwd_txn_id``
equal to its ``txn_id``. A forward stays outstanding until its second beat
has arrived, or until the owner declines it with ``RSP_SNP_RESP`` or
``DAT_SNP_RESP_DATA`` carrying the snoop's ``txn_id``. A forward whose
Fwded response (``RSP_SNP_RESP_FWDED``, or a ``DAT_SNP_RESP_DATA_FWDED``
beat) with the snoop's ``txn_id`` has arrived can no longer be declined and
ends only with its second beat, because that ``txn_id`` may already name a
later transaction. Any other such beat is stray. It is dropped on arrival,
its credit is granted again, and it is logged as ``EVT_ERR_STRAY_DAT``
(section 11.1). A stray beat never reaches a requester and never takes room
in a forward FIFO.

6.9 Cache maintenance
---------------------

CleanShared, CleanInvalid and MakeInvalid run as follows:

1. The RN sends the request. An RN-F sends CleanShared only for a line it
   holds in I, SC or UC, and CleanInvalid or MakeInvalid only for a line in
   I.
2. Once active, the home node sends SnpCleanShared, SnpCleanInvalid or
   SnpMakeInvalid to every holder other than the requester.
3. Passed-dirty data from CleanShared or CleanInvalid is written to memory,
   and the home node waits for that write's Comp. MakeInvalid discards the
   line, because its snoop returns no data.
4. The home node sends Comp I and the entry releases. CleanShared leaves the
   SF unchanged. CleanInvalid and MakeInvalid leave it invalid.

6.10 Atomics
------------

Each atomic is executed near, in the home node, or far, in the SN-F, as
chosen by the atomic region registers (section 10.3). An atomic that matches
no enabled region is near. The region is taken when the request is admitted,
so a later change of the registers does not move an atomic already in the
tracker.

The three kinds of data are kept apart in separate line buffers: InitialData
(the line before the atomic), TxnData (the requester's operand) and NewData
(the line after it). The requester sends TxnData as two ``DAT_NCB_WR_DATA``
beats with ``be`` set on its operand bytes. The snoop targets are every
holder, the requester included, and the snoop is SnpUnique. An RN-F must
answer a snoop to a line while its own atomic to that line is outstanding.

A near AtomicLoad, AtomicSwap or AtomicCompare, following AMBA CHI write and
atomic flows, section 5.4.1, runs as follows:

1. The RN sends the atomic. The home node allocates an entry and, once it
   is active, its three line buffers, and sends DBIDResp. A speculative
   ReadNoSnp is issued when the buffers are granted before the lookup
   result, and not otherwise.
2. Once active, the home node sends SnpUnique to every holder.
3. A UD holder answers ``SnpRespData`` I with ``pass_dirty``, and that data
   is the InitialData. Other holders answer ``SnpResp`` I. When no response
   carries data, the InitialData is the memory line, read speculatively or
   read after the lookup. Clean snoop data, where a holder returns any, is
   equal to memory and may be used instead.
4. Once every snoop response and the InitialData are in, the home node sends
   CompData I carrying the InitialData as two beats. The requester must not
   cache it.
5. The requester sends TxnData.
6. With InitialData and TxnData, the home node computes NewData and writes
   the whole line to the SN-F with WriteNoSnpFull. Speculative data that a
   snoop made unnecessary is discarded.
7. The entry releases after the SN-F's Comp. The SF entry is invalid.

A near AtomicStore, following section 5.4.2 of the same document, runs the
same steps, except that the completion is a Comp without data. Its DBIDResp
waits for the lookup. When the lookup finds no snoop target, Comp is merged
with DBIDResp into one CompDBIDResp. Otherwise DBIDResp is sent first and
Comp once every snoop response has arrived.

A far atomic, following section 5.4.3 of the same document, runs as follows:

1. The RN sends the atomic. The home node allocates an entry and, once it
   is active, its three line buffers, and sends DBIDResp, or CompDBIDResp
   for an AtomicStore whose lookup finds no snoop target. No speculative
   read is issued.
2. Once active, the home node sends SnpUnique to every holder.
3. Passed-dirty snoop data is written to the SN-F with WriteNoSnpFull, and
   the home node waits for its Comp. Clean snoop data is discarded.
4. The requester sends TxnData.
5. With the snoop data written and TxnData in, the home node sends the
   atomic to the SN-F, receives its DBIDResp and sends the TxnData.
6. For an AtomicStore the SN-F answers Comp, and the home node sends Comp to
   the requester once every snoop response has arrived, if it has not
   already. For the other atomics the SN-F returns the InitialData as two
   CompData beats, and the home node sends them to the requester as
   CompData I.
7. The entry releases after the SN-F's Comp or CompData.

The operand of AtomicStore, AtomicLoad and AtomicSwap is the 2\ :sup:`size`
bytes at ``addr``. AtomicSwap writes TxnData's operand. AtomicLoad and
AtomicStore apply ``amo_op`` (section 3.1). For AtomicCompare of size ``s``,
the window is the 2\ :sup:`s` byte aligned block containing ``addr``. The
compare value is the half of the TxnData window that holds ``addr`` and the
swap value is the other half. When the memory bytes at ``addr`` equal the
compare value they are replaced by the swap value, otherwise the line is
unchanged. With ``endian`` set, the byte at the lowest address is the most
significant byte of each operand. Bytes of the line outside the operand keep
their InitialData values.

The memory operand bytes are the bytes at ``addr`` that the atomic may
change: 2\ :sup:`size` bytes, or 2\ :sup:`s-1` for an AtomicCompare. The
TxnData operand bytes are those sent with ``be`` set, the whole window for an
AtomicCompare. When any memory operand byte of InitialData or any TxnData
operand byte is poisoned, every 64-bit chunk of NewData that holds a memory
operand byte is poisoned, also when a compare fails. The other chunks keep
the poison of InitialData. CompData carries the InitialData with its poison.

The completion carries the worst ``resp_err`` of the snoop responses and of
the memory read of the InitialData (section 11.1). An SN-F error on the
NewData write, or on a far AtomicStore's write of snoop data, is carried by
the requester's completion if that has not been sent when the SN-F answers,
and is otherwise logged as ``EVT_ERR_SN_RESP``. The CompData of a far
AtomicLoad, AtomicSwap or AtomicCompare carries the SN-F's ``resp_err``
alone, so an error in its snoop responses and an SN-F error on its write of
snoop data are each logged as ``EVT_ERR_SN_RESP`` with the line's SN-F port.
Two such errors of one
atomic are two events, whatever cycles they arrive in.

6.11 Exclusive accesses
-----------------------

One monitor per RN-F port and ``lp_id`` (64 in all) holds a line address or
nothing. ``excl`` is honoured on ReadClean, ReadShared, ReadNotSharedDirty,
CleanUnique, ReadNoSnp, WriteNoSnpFull and WriteNoSnpPtl from RN-F ports, and
ignored on every other opcode and on RN-I ports. The rules follow:

* An exclusive read sets the requester's monitor to its line, also when its
  data carries DERR or NDERR, and returns CompData with ``resp_err`` EXOK
  unless the data carries DERR or NDERR.
* An exclusive CleanUnique or WriteNoSnp passes when the requester's
  monitor holds its line. A passing request runs its normal flow, completes
  with ``resp_err`` EXOK (or the worse error of its flow) and clears every
  other monitor on the line. The requester's own monitor stays set.
* A failing exclusive CleanUnique sends no snoop, leaves the SF unchanged and
  receives Comp SC with ``resp_err`` OK. The RN-F keeps the state it had and
  must not write.
* A failing exclusive WriteNoSnp receives DBIDResp as usual. Its data is
  dropped, no memory write is made, and Comp carries ``resp_err`` OK.
* Any non-exclusive WriteNoSnp, WriteUnique, ReadUnique, CleanUnique,
  MakeUnique, MakeInvalid or atomic to a line clears every monitor on it.
  A request whose ``excl`` is ignored counts as non-exclusive. CopyBacks,
  Evict, reads, CleanShared, CleanInvalid and failing exclusive stores leave
  monitors unchanged.
* A reset clears every monitor. A disconnect of an RN-F clears all its
  monitors once, at the end of the first cycle in which the node is no
  longer connected. That is the cycle after the first cycle in which its
  SYSCOREQ is sampled low (section 9.1). The clear comes ahead of any
  monitor update made in the same cycle, so an exclusive store of the node
  decided in that cycle fails, and an exclusive read that sets its monitor
  in that cycle keeps it.
* Apart from the disconnect, the monitors of a node follow the rules above
  whether or not it is connected. An exclusive ReadNoSnp of a node that is
  not connected therefore sets its monitor and returns EXOK, and its
  exclusive WriteNoSnp passes while the monitor still holds the line.

An exclusive store is decided, and an exclusive read sets its monitor, in
the cycle after the request becomes active on its line (section 5.5). The
monitors take one operation per cycle, in round-robin order over the
tracker entries, so this can be up to ``NUM_TRK`` - 1 cycles later while
other entries have operations waiting. An exclusive read that becomes
active in or after the first cycle in which its node's SYSCOREQ is sampled
low therefore keeps its monitor through the disconnect, and one that became
active ``NUM_TRK`` or more cycles before that cycle loses it. For a read
that became active in between, either outcome is correct. A clearing request
clears the monitors of its line once its new value is visible: an atomic
when the SN-F answers its NewData write or its far atomic, a write when the
SN-F answers its write, and any other request when its snoops have been
answered. Every one of these points comes before the request releases its
line, so the order of monitor updates on a line is the order of its
requests. Two exclusive stores to one line therefore pass in their order on
the line. The first passes if its monitor is set, and the second then
fails.

6.12 Ordered write streams
--------------------------

A WriteNoSnp or WriteUnique from an RN-I with ``order`` set belongs to
stream (port, ``stream_id``), and follows the previous ordered write of its
stream that is still allocated. The later write never makes its data
visible before the earlier one, because it waits for the earlier one at
three points:

* Its SN-F write is issued only after the earlier write has sent its data to
  the SN-F and received the SN-F's Comp.
* Its Comp to the RN-I is sent only after the earlier write's Comp.
* It releases its line only after the earlier write has released.

Writes of different streams are not ordered with each other, and a stream
never waits for another. An RN-I sends the next ordered write of a stream
only after DBIDResp for the previous one. ``order`` on RN-F requests and on
other opcodes of RN-I ports is ignored, apart from the reads below.

A ReadNoSnp or ReadOnce from an RN-I with ``order`` set receives
``RSP_READ_RECEIPT`` once it is allocated. Its memory read is issued only
after the ReadReceipt has been passed to the port's RSP channel, so the
ReadReceipt arrives before the data unless the RN-I withholds its RSP
credits for longer than the SN-F read latency. A read served by direct
cache transfer can reach the RN-I before its ReadReceipt. The RN-I sends its
next ordered read only after the ReadReceipt.

6.13 Back-invalidation
----------------------

An allocation into a set with no free enabled way evicts the pseudo-LRU way
(section 13.2) into the victim buffer, and the victim line is then
serialized like a request. Once the victim is active on its line, the
back-invalidation runs these steps:

1. The home node sends SnpCleanInvalid, with ``txn_id`` ``NUM_TRK + v``, to
   every connected RN-F of the victim's presence vector.
2. Passed-dirty data is written to memory with WriteNoSnpFull and the home
   node waits for its Comp.
3. The victim entry is freed and the line passes to the next transaction.

An RN-F answers a back-invalidation as any SnpCleanInvalid. An SN-F error on
the write is logged (section 11), because no requester is waiting for it.

7 Snoops
========

7.1 Permitted responses
-----------------------

An RN-F answers every snoop exactly once, from the state it holds when the
snoop arrives. The responses the home node accepts for each snoop and state
are given in the table below. "Resp X" is ``RSP_SNP_RESP`` with state X.
"Data X" is two ``DAT_SNP_RESP_DATA`` beats with state X, and "PD" means
``pass_dirty`` is set. The state in the response is the RN-F's state after
the snoop.

.. list-table::
   :header-rows: 1
   :widths: 22 12 16 20 30

   * - Snoop
     - I
     - SC
     - UC
     - UD
   * - SnpOnce
     - Resp I
     - Resp SC
     - Resp UC, Data UC
     - Data UD, Data SC PD, Data I PD
   * - SnpNotSharedDirty
     - Resp I
     - Resp SC, Resp I
     - Resp SC, Data SC, Resp I
     - Data SC PD, Data I PD
   * - SnpUnique
     - Resp I
     - Resp I
     - Resp I, Data I
     - Data I PD
   * - SnpCleanShared
     - Resp I
     - Resp SC, Resp I
     - Resp UC, Resp I
     - Data UC PD, Data I PD
   * - SnpCleanInvalid
     - Resp I
     - Resp I
     - Resp I, Data I
     - Data I PD
   * - SnpMakeInvalid
     - Resp I
     - Resp I
     - Resp I
     - Resp I

The forwarding snoops (section 6.8) accept the responses below in addition
to those of their non-forwarding snoop. A forward is made only by a UC or UD
owner.

.. list-table::
   :header-rows: 1
   :widths: 26 32 42

   * - Snoop
     - UC owner
     - UD owner
   * - SnpOnceFwd
     - RespFwded UC, forwards I
     - RespFwded UD, forwards I. DataFwded I PD, forwards I
   * - SnpNotSharedDirtyFwd
     - RespFwded SC or I, forwards SC
     - DataFwded SC PD or I PD, forwards SC
   * - SnpUniqueFwd
     - RespFwded I, forwards UC
     - RespFwded I, forwards UD with ``pass_dirty``

7.2 Obligations of an RN-F
--------------------------

The home node relies on the RN-F behaviour below, and the testbench's RN-F
models must follow it:

* A read is sent only for a line held in I, except ReadUnique, which may be
  sent from SC. CleanUnique is sent from SC, MakeUnique from I or SC,
  WriteBackFull from UC or UD, WriteCleanFull from UD, and Evict from SC or
  UC. The RN-F moves to I when it sends WriteBackFull or Evict, and to UC
  when it sends WriteCleanFull, as far as its own accesses are concerned.
* An RN-F has at most one request outstanding per line.
* SC and UC lines may be dropped silently. UD lines must be written back.
* A snoop that arrives while the RN-F has a request outstanding to the line
  is answered from the RN-F's current state. The home node never snoops a
  line between the requester's data or Comp and its CompAck.
* An RN-F accepts snoops and read data without depending on any of its own
  channels into the home node, other than for the snoop response itself.
* Before it is connected (SYSCOACK high), an RN-F sends only ReadNoSnp and
  WriteNoSnp, and before it lowers SYSCOREQ it holds no line and has no
  snoopable request outstanding.

8 Requests that meet
====================

The table below gives the outcome wherever requests, snoops or resets can
meet on one line or one resource. "Free" means either order can be seen and
the testbench must accept both.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - Two requests to one line from different ports
     - Serialized in allocation order, which is free. The later one
       becomes active only after the earlier releases, so the earlier's
       completion (and CompAck, when expected) is sent first. CompData
       counts as sent when its last beat enters the egress queue of its
       port. Without CompAck, the earlier's last beat can therefore reach
       its port after the later's completion reaches another port, while
       the earlier requester withholds DAT credits.
   * - Two requests to one line from one RN-I
     - Served in arrival order on that port.
   * - Lane 0 and lane 1 allocate the same line in one cycle
     - The lane 0 request is ordered first.
   * - Requests to different lines
     - Order free, except the ordered writes of one RN-I stream.
   * - WriteBackFull or WriteCleanFull crossed by another request's snoop
     - The RN-F answers the snoop from its current state, then sends its
       CopyBack data with the state it holds at CompDBIDResp. Data in state
       I is dropped and memory is not written.
   * - Evict crossed by a snoop
     - The RN-F answers Resp I. The Evict completes with Comp I.
   * - CopyBack crossed by a back-invalidation of its line
     - Whichever is allocated first is active first. If the
       back-invalidation is first, its snoop takes the dirty data to
       memory and the CopyBack later completes with data in state I. If
       the CopyBack is first and not yet looked up, its lookup may take the
       victim back and no snoop is sent. Memory ends with the dirty data
       either way.
   * - CleanUnique whose copy is invalidated while it waits
     - It completes with Comp UC, the RN-F ends in I and the SF shows it
       as U. The RN-F must issue ReadUnique to write the line.
   * - A read or atomic whose speculative read races its snoop
     - The requester receives exactly one copy of the line, two beats. The
       SN-F may see a second ReadNoSnp of the line for the same request,
       because a read whose first beat was dropped is read again.
   * - Forwarding snoop meeting the owner's CopyBack
     - The owner declines (section 6.8), and the line comes from the
       snoop data or from memory.
   * - A lookup that needs a victim while the victim buffer is full
     - The request is delayed until an entry frees. It is never retried or
       lost.
   * - A lookup that takes back a victim and itself needs a victim
     - It places its own victim in the entry it took back in the same
       cycle, and never waits for a free entry.
   * - Tracker full
     - Requests with ``allow_retry`` set are retried (section 5.4).
       Credited resends always find their reserved entry.
   * - Line buffers or SN-F slots exhausted
     - Requests are delayed, never retried. The reserve of line buffers is
       kept for CopyBack and back-invalidation writes (section 6.1), and
       four slots of each SN-F port for writes and far atomics.
   * - Requester's DAT credits all held or withheld
     - The requester's flows that send line-buffer data wait before they
       take buffers, never retried, and its memory lines can be reclaimed
       and read again. Other requesters' flows are allocated meanwhile
       (section 6.1).
   * - Ingress FIFO full
     - The requester holds no credit and waits.
   * - Atomic from an RN-F holding the line
     - The requester is snooped with SnpUnique and its dirty data is the
       InitialData.
   * - Two exclusive stores to one line
     - The first in line order passes, the second fails.
   * - Disconnect with snoops outstanding to the node
     - SYSCOACK falls only after every snoop sent to the node has been
       answered (section 9.1).
   * - Way shutdown with lookups in flight to the leaving ways
     - Every lookup sees either the entry or its back-invalidation, never a
       stale miss (section 9.2).
   * - SF error found by a lookup
     - A corrected error is invisible at the ports. An uncorrectable one
       makes the lookup a damaged-set miss (section 6.2).
   * - Home-node reset during traffic
     - Every transaction is lost (section 4.4). Lines with a write in
       progress are unknown.
   * - Request arriving during the SF initialization sweep
     - Held in the ingress FIFO and admitted after the sweep, or retried
       where the low class has no room (section 5.3).

9 Power
=======

9.1 Coherency connect and disconnect
------------------------------------

Each RN-F has a SYSCOREQ/SYSCOACK pair, and SYSCOACK is low after reset.
When SYSCOREQ rises, the home node raises SYSCOACK within 8 cycles, or once
the SF initialization sweep and any clean-up sweep for that node have
finished if either is running. From the cycle in which SYSCOACK rises the
node's presence bits count and it is snooped.

When SYSCOREQ falls, the node stops being connected in the next cycle: a
lookup decided in the first cycle in which SYSCOREQ is sampled low still
counts the node, and every later one masks its presence bits, as every later
victim does. No snoop accepted from then on targets the node. Snoops already
queued for it, and those of a flow whose lookup counted it, are still sent
and answered from the node's current state, passing dirty data on if it
still holds any. SYSCOACK falls once every snoop sent to the node has been
answered. The node
must answer them (with Resp I, since it holds no line) until SYSCOACK falls.
A background sweep of the SF clears the node's presence bits in every
enabled way (section 9.5). Because no lookup counts the node after the
cycle in which SYSCOREQ is sampled low, the sweep may be accepted from the
next cycle on, while snoops to the node are still unanswered, so it can
start before SYSCOACK falls. SYSCOREQ may rise again only after SYSCOACK has
fallen, and the reconnect is acknowledged only after the clean-up sweep has
finished. Nodes that disconnect while a clean-up sweep runs are cleared by
the next one.

A lookup never records the presence of a node that is not connected. A
snoopable request from such a node breaks section 7.2. It is served like any
other request, but its requester is given no presence bit, so the SF does
not cover the line it receives.

9.2 Snoop-filter way shutdown
-----------------------------

The SF runs with 16, 8 or 4 ways. With 8 ways, macros 0 and 1 (ways 0 to 7)
are on, and with 4 ways macro 0 (ways 0 to 3). The way count is forced by
``SF_WAY_CTRL.WAYS``, or follows the SF occupancy when ``SF_WAY_CTRL.AUTO``
is set. In automatic mode the SF drops from 16 to 8 ways when the occupancy
falls below ``SHRINK8``, from 8 to 4 below ``SHRINK4``, and grows from 4 to 8
above ``GROW8`` and from 8 to 16 above ``GROW16``. One step is taken at a
time, and a change of the register during a step takes effect after it.
During the initialization sweep every macro is on and the way count follows
the register (16 ways in automatic mode). The unused macros are placed in
retention or switched off when that sweep finishes.

A shrink stops allocation into the leaving ways, then sweeps them. Every
valid entry found is pushed through the victim buffer and back-invalidated
(section 6.13), so the ports see SnpCleanInvalid with a victim-buffer
context. The sweep leaves every row of the leaving macros zero. Only then
are the ways no longer read, and one cycle later their macros are placed in
retention or switched off as ``SF_WAY_CTRL.OFF_SELECT`` selects. While a
macro is parked it follows ``OFF_SELECT``. A grow powers the macros up. A
macro that has been off since it was last cleared is swept to zero before
lookups read it, and lookups and allocation then use the new ways from the
same cycle. Every finished step increments ``CNT_WAY_CHANGE`` and sets
``IRQ_STATUS.WAY_DONE``.

The power state of each macro is driven at the ports, bit ``m`` of
``o_sf_macro_retain`` and ``o_sf_macro_off`` for macro ``m`` in all four
banks. Each bit comes straight from a register, and the two are never high
together. The states are given below.

==========  =======================  ====================  ===============
State       ``o_sf_macro_retain``    ``o_sf_macro_off``    Contents
==========  =======================  ====================  ===============
On          0                        0                     Kept
Retention   1                        0                     Kept
Off         0                        1                     Lost
==========  =======================  ====================  ===============

The RAM macros of the ASAP7 platform have no power or retention pin, and the
kit has no power-switch cell, so the layout builds no switched domain. For
every RAM macro that holds SF macro ``m``, the chip must provide a power
switch that cuts the macro's supply while ``o_sf_macro_off[m]`` is high,
the retention control that holds its contents while
``o_sf_macro_retain[m]`` is high, and isolation that clamps its outputs
while either is high. Without them both states only stop the macro's clock
and chip enable, and the macro keeps its leakage.

When a grow powers macros up, their outputs fall together, and the home
node neither reads nor writes those macros, by a lookup or by the clear
sweep, until ``SF_MACRO_WAKE`` cycles have passed (64 cycles, 178 ns at
360 MHz). The chip's power switch and retention exit must be complete
within that time. Every grow therefore takes at least 64 cycles. The
outputs are low in reset, and the reset rule of section 4.4 covers a reset
taken while a macro is parked.

A lookup in flight during a change finds either the entry or the line owned
by its back-invalidation, at every pipeline stage. While ways leave, a
lookup still hits in them, and a hit may change the entry in place. A miss
allocates only in the remaining ways, and when those are full it evicts one
of them.

The SF occupancy (``SF_STATUS.OCCUPANCY``, net ``sf_occupancy``) is the
number of entries with any presence bit set, counted from the stored bits
in every macro. An entry whose only holders have disconnected is counted
until the clean-up sweep clears it. The rules below define it exactly.

* A lookup or sweep step that writes an entry changes the count by the
  difference in occupied entries, from the third cycle after the cycle in
  which it is decided in the bank's L2 stage. For a lookup that is the
  second cycle after the cycle in which its result is valid. A lookup that
  writes nothing leaves the count unchanged.
* An entry dropped as uncorrectable is counted out if its stored presence
  bits, as read with the error, were not all zero. The count therefore
  drifts by one for each dropped entry whose presence bits read all zero
  while the entry was valid, or read not all zero while it was empty.
* Every node sweep (section 9.5) recounts the entries of the macros it
  reads, with lookups running beside it. From the second cycle after
  ``sweep_done`` the count equals the number of entries with a presence
  bit set, changed by later lookups as above, so any drift is removed. The
  count is never below zero.

9.3 Clock enables and clock gates
---------------------------------

The home node derives a clock enable for each tracker entry, each line
buffer and each pipeline. A tracker entry's enable is high in every cycle
in which its state changes, and otherwise only while the entry asks for a
grant or awaits an answer. A sweep is work, and its last row and last
back-invalidation count as completions. The enables are observed by the
testbench (section 13.1).

Each enable drives one integrated clock gate (``kh_clkgate``), and the
registers of that entry, buffer or pipeline are clocked by the gated clock.
The link ingress has a gate per receive channel, and its enable is the OR of
the channel enables and of the enable of its error collector.
The gate is also open while ``i_rst_n`` is low, so the synchronous reset
reaches every gated register. A register whose next value differs from its
present value while its enable is low is an error, and every gated unit
asserts that it never happens. The registers behind each gate, and those
left on the free-running clock with the reason, are listed in the
architecture description. The gates' test enable is tied low, because the
design has no scan mode.

The snoop filter's victim buffer, sweep control, arbiters and registered
outputs, which serve all four banks, have a gate of their own, and so do
the register block's error log and event counters. The registers below
stay on the free-running clock.

* The APB interface and the sampled status, events and errors of the
  register block. Its gate opens for the sampled events and errors and in
  the access phase of a write to ``ERR_FIRST``, ``CNT_CTRL`` or
  ``ERR_COUNT``, never for a read.
* The configuration fields and ``IRQ_STATUS``, read by the other units and
  set by causes in every cycle.
* ``CNT_CYCLES``, which changes in every counting cycle, and
  ``CNT_CG_PIPE`` with its sum stages, which counts the register block's
  own enable.
* The power manager: the Q-Channel synchronizer, the node and way states,
  the macro power states and the sweep port. It must follow its inputs while
  every other unit is idle, and it decides when the other gates open.

9.4 Q-Channel
-------------

``i_qreqn`` passes through a two-stage synchronizer. ``o_qactive`` is high
in the cycle after the tracker, victim buffer, admission, SF, line buffers,
snoop unit, memory requester, link ingress or a sweep or way change is
busy, or after a wake input is high. The wake inputs are every
``i_rn_rxlinkactivereq`` and ``i_sn_rxlinkactivereq``, ``i_psel``, and an
``i_rnf_syscoreq`` bit that differs from its ``o_rnf_syscoack`` (a connect
or disconnect in progress). A steady SYSCOREQ of a connected RN-F does not
hold ``o_qactive`` high.

The controller may stop ``i_clk`` once ``o_qacceptn`` is low. From the
cycle in which the node starts to stop its transmit links until it leaves
the quiesced state, ``o_qactive`` is therefore also high, without a clock
edge, whenever a wake input is high, so the controller can restart the
clock and raise ``i_qreqn``. This path from the wake inputs to
``o_qactive`` is combinational and is timed by the port delays of the
constraints. ``o_qactive`` is low in reset.

When ``i_qreqn`` falls (after the synchronizer) and none of these units is
busy, no sweep or way change is running and every receive link is in STOP,
the home node lowers its transmit link requests, returns its credits, and
lowers ``o_qacceptn`` once every transmit link is in STOP. Otherwise it
raises ``o_qdeny``, and lowers it after ``i_qreqn`` rises. While the
transmit links stop and while quiesced (``i_qreqn`` and ``o_qacceptn`` low),
no receive link activation is acknowledged. No sweep starts in that time.
A way change written to ``SF_WAY_CTRL``, a threshold crossing or a fall of
``i_rnf_syscoreq`` is taken, but its sweep waits, and ``o_qactive`` is high
until it has run, so the controller is asked to end the quiesced state.
When ``i_qreqn`` rises the home node raises ``o_qacceptn`` and its transmit
link requests again. The node
leaves reset in the running state, so the controller must hold ``i_qreqn``
high across a home-node reset.

The Q-Channel states reported in ``PWR_STATUS.QSTATE`` are given below.

=====  =======================  =============================================
Code   State                    Outputs
=====  =======================  =============================================
0      Running                  ``o_qacceptn`` high, ``o_qdeny`` low
1      Stopping or restarting   Transmit links stopping, or ``o_qacceptn``
                                just raised
2      Quiesced                 ``o_qacceptn`` low
3      Denied                   ``o_qdeny`` high
=====  =======================  =============================================

9.5 Sweeps
----------

Sweeps run in the SF bank pipelines beside lookups, one at a time, and all
four banks sweep together. A step takes the bank port when the bank's
lookup queue is empty, or after four lookups have gone ahead of it, so
neither a sweep nor the lookups can be starved. The kinds are listed below.

===============  ============================  ================================
Kind             Used for                      Step
===============  ============================  ================================
``SWEEP_NODES``  Disconnect clean-up           Reads one macro row, clears the
                                               nodes' bits, writes the row if
                                               it changed
``SWEEP_EVICT``  Shrink                        Reads one macro row. While the
                                               row holds a valid entry, evicts
                                               the first one and writes the
                                               row without it, then reads it
                                               again. A row left with no valid
                                               entry is written to zero unless
                                               it reads as zero
``SWEEP_CLEAR``  Grow from off                 Writes one row of every listed
                                               macro to zero, without a read
===============  ============================  ================================

A node clean-up goes ahead of a way change when both wait. Node and clear
steps follow one another through the pipeline, so with no lookups a node
clean-up takes one cycle per macro row read plus one per row written in each
bank (``4 * SF_ROWS`` cycles and the writes, with 16 ways). An evict step is
issued only after the previous step has been decided, and a step that finds
the victim buffer full is repeated. Rows with a correctable
error are repaired and entries with an uncorrectable one dropped (section
11.2), as for a lookup. A step costs one macro enable for the read and one
for each write, so a clean-up of 16 ways costs ``4 * SF_ROWS`` reads per bank
plus one write per changed macro row. The end of a sweep counts as a
completion for idle gating (section 12.5).

10 Registers
============

10.1 APB access
---------------

The registers are reached through an APB port with a 12-bit byte address and
32-bit registers. Every access completes with no wait state. ``o_pready`` is
low in the cycle that ends with the first rising edge at which ``i_rst_n`` is
sampled high, and high from the next cycle, so an access phase in that cycle
is extended by one cycle. It is low while ``i_rst_n`` is low, and no transfer
completes in reset.
``o_prdata`` and ``o_pslverr`` are valid in the access phase. In every
cycle that follows a cycle with ``i_psel`` low, both are low. A read returns
the register as it was at the end of the setup phase.

An offset that is not in the map, or an address with bits [1:0] not zero,
completes with ``o_pslverr`` high, reads as zero and writes nothing. Writes
honour ``i_pstrb``: only byte lanes whose strobe is set are written, and a
W1C bit is cleared only when its lane's strobe is set. A WC register is
cleared by any write with at least one strobe set, whatever the data. Writes
to read-only fields are ignored without error, and reserved bits read as
zero. ``i_pprot`` is ignored.

10.2 Register map
-----------------

The registers are listed below. Access types are RO (read only), RW, W1C
(write 1 to clear) and WC (any write clears). Reset values are for the full
build, with reduced-build values in brackets.

==========  ====================  ======  ==========================  ==========================================
Offset      Name                  Access  Reset                       Contents
==========  ====================  ======  ==========================  ==========================================
0x000       ``ID``                RO      0x480F_2040 [0x480C_2010]   Build sizes
0x004       ``QOS_CTRL``          RW      0x0004_0408                 QoS threshold, reserve, low period
0x008       ``SF_WAY_CTRL``       RW      0x0000_0000                 Way mode, automatic mode, off select
0x00C       ``SF_WAY_THR8``       RW      0x3000_2000 [0x0600_0400]   Thresholds between 16 and 8 ways
0x010       ``SF_WAY_THR4``       RW      0x1800_1000 [0x0300_0200]   Thresholds between 8 and 4 ways
0x040+16r   ``AMO_BASE_LO``       RW      0                           Atomic region r base, bits [31:12]
0x044+16r   ``AMO_BASE_HI``       RW      0                           Region r base [43:32], far, enable
0x048+16r   ``AMO_MASK_LO``       RW      0                           Region r mask, bits [31:12]
0x04C+16r   ``AMO_MASK_HI``       RW      0                           Region r mask, bits [43:32]
0x100       ``OCC_STATUS``        RO      0                           Tracker, victim and buffer occupancy
0x104       ``SF_STATUS``         RO      0                           SF occupancy, way mode, sweeps
0x108       ``RN_RX_LINK``        RO      0                           Receive link state per RN port
0x10C       ``RN_TX_LINK``        RO      0                           Transmit link state per RN port
0x110       ``SN_LINK``           RO      0                           Link states of the SN-F ports
0x114       ``COH_STATUS``        RO      0                           SYSCOACK, disconnects, snoops pending
0x118       ``PWR_STATUS``        RO      0                           Macro power states, Q-Channel state
0x11C       ``SF_DAMAGED``        RO      0                           Damaged-set records per bank
0x200       ``ERR_FIRST``         W1C     0                           First error kind and port
0x204       ``ERR_ADDR_LO``       RO      0                           First error address, bits [31:0]
0x208       ``ERR_ADDR_HI``       RO      0                           First error address, bits [43:32]
0x240+4k    ``ERR_COUNT``         WC      0                           Count of error kind k (0 to 9)
0x300       ``CNT_CTRL``          RW      0x0000_0001                 Counter enable and clear
0x304       ``CNT_CYCLES``        RO      0                           Cycles counted
0x308       ``CNT_REQ``           RO      0                           Requests allocated
0x30C       ``CNT_RETRY``         RO      0                           RetryAcks sent
0x310       ``CNT_SNP``           RO      0                           Snoop flits sent
0x314       ``CNT_SF_CE``         RO      0                           SF macro enables
0x318       ``CNT_WAY_CHANGE``    RO      0                           Way changes finished
0x31C       ``CNT_CG_TRK``        RO      0                           Tracker enable-high entry cycles
0x320       ``CNT_CG_BUF``        RO      0                           Buffer enable-high buffer cycles
0x324       ``CNT_CG_PIPE``       RO      0                           Pipeline enable-high pipeline cycles
0x400       ``IRQ_STATUS``        W1C     0                           Interrupt causes
0x404       ``IRQ_ENABLE``        RW      0x0000_000A                 Interrupt enables
==========  ====================  ======  ==========================  ==========================================

10.3 Configuration fields
-------------------------

The configuration fields are given below. A field reads back as written,
and the clamped value given in the table is the one the design uses. A
change takes effect from the cycle after the write, except where the table
of changes under traffic below says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 20 12 10 58

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``ID``
     - 
     - [7:0], [15:8], [23:16], [27:24], [31:28]
     - Tracker entries, line buffers, log2 of SF entries, RN-F ports,
       RN-I ports
   * - ``QOS_CTRL``
     - ``QOS_HIGH_MIN``
     - [3:0]
     - Lowest ``qos`` of the high class, reset 8
   * - 
     - ``HIGH_RESERVE``
     - [14:8]
     - Entries kept from the low class, reset 4. Values above
       ``NUM_TRK - 1`` act as ``NUM_TRK - 1``.
   * - 
     - ``LOW_GRANT_PERIOD``
     - [19:16]
     - Every this many freed entries one goes to the low class, reset 4.
       0 acts as 1.
   * - ``SF_WAY_CTRL``
     - ``WAYS``
     - [1:0]
     - Forced way count when ``AUTO`` is clear: 0 is 16, 1 is 8, 2 is 4.
       3 acts as 0.
   * - 
     - ``AUTO``
     - [4]
     - Way count follows occupancy
   * - 
     - ``OFF_SELECT``
     - [8]
     - Unused macros are 0 retained, 1 switched off
   * - ``SF_WAY_THR8``
     - ``SHRINK8``, ``GROW16``
     - [15:0], [31:16]
     - Occupancy below which 16 ways drop to 8, above which 8 grow to 16
   * - ``SF_WAY_THR4``
     - ``SHRINK4``, ``GROW8``
     - [15:0], [31:16]
     - Occupancy below which 8 ways drop to 4, above which 4 grow to 8
   * - ``AMO_BASE_LO``, ``AMO_MASK_LO``
     - ``ADDR``
     - [31:12]
     - Address bits [31:12] of the base or mask
   * - ``AMO_BASE_HI``, ``AMO_MASK_HI``
     - ``ADDR``
     - [11:0]
     - Address bits [43:32] of the base or mask
   * - ``AMO_BASE_HI``
     - ``FAR``
     - [30]
     - Atomics in the region are forwarded to the SN-F
   * - 
     - ``ENABLE``
     - [31]
     - Region is in use

An atomic is in region ``r`` when the region is enabled and its address
agrees with the base on every address bit [43:12] set in the mask. When
several regions match, the lowest-numbered decides.

Every field may be changed under traffic. The effect of a change on
requests in flight is given in the table below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Change under traffic
   * - ``QOS_HIGH_MIN``
     - Classifies every request whose REQ flit is valid at its port from the
       cycle after the access-phase cycle in which ``o_pready`` is high, so
       an access phase extended by a wait state moves that cycle with it.
       A request received earlier
       keeps its class, also while it is held in its ingress queue. A
       request resent with a credit keeps the class of its credit.
   * - ``HIGH_RESERVE``
     - The room of the low class is recomputed every cycle. Lowering the
       reserve lets the low class allocate at once. Raising it takes no entry
       back: the low class allocates no entry until enough of its entries
       are freed.
   * - ``LOW_GRANT_PERIOD``
     - The count of freed entries carries over. When it is already at or
       above the new period, the next low-class credit is due at once.
   * - ``WAYS``, ``AUTO``, ``OFF_SELECT``, thresholds
     - Read by the power manager every cycle. A way change follows section
       9.2, and a change of the register during a step takes effect after
       that step.
   * - Atomic regions
     - Decide near or far for atomics allocated from the next cycle. An
       atomic already allocated keeps its choice.

10.4 Status fields
------------------

The status fields are given below. Link states use the ``kh_link_state_e``
codes. Every field is sampled every cycle, and a read returns the state of
the cycle before its setup phase.

.. list-table::
   :header-rows: 1
   :widths: 20 14 12 54

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``OCC_STATUS``
     - ``TRK_USED``
     - [7:0]
     - Tracker entries allocated
   * - 
     - ``VB_USED``
     - [12:8]
     - Victim-buffer entries allocated, counting a victim that waits behind
       a request of its line as well as one whose back-invalidation runs
   * - 
     - ``DBUF_USED``
     - [21:16]
     - Line buffers allocated
   * - ``SF_STATUS``
     - ``OCCUPANCY``
     - [15:0]
     - SF entries with a presence bit set, all ways
   * - 
     - ``WAYS``
     - [17:16]
     - Current way count, coded as ``SF_WAY_CTRL.WAYS``
   * - 
     - ``WAY_BUSY``
     - [18]
     - A way change has been taken and has not finished
   * - 
     - ``READY``
     - [19]
     - Initialization sweep finished
   * - 
     - ``SWEEP_BUSY``
     - [20]
     - A sweep is running or waits to start, the initialization sweep
       included
   * - ``RN_RX_LINK``, ``RN_TX_LINK``
     - 
     - [2n+1:2n]
     - Link state of RN port n (0 to 11)
   * - ``SN_LINK``
     - 
     - [1:0], [3:2], [5:4], [7:6]
     - Receive link of SN-F 0 and 1, transmit link of SN-F 0 and 1
   * - ``COH_STATUS``
     - ``SYSCOACK``
     - [7:0]
     - SYSCOACK per RN-F
   * - 
     - ``DISCONNECTING``
     - [15:8]
     - Disconnect drain or clean-up sweep in progress per RN-F
   * - 
     - ``SNP_PENDING``
     - [23:16]
     - A snoop to the RN-F is unanswered, or a lookup has counted the RN-F
       and its snoop is not yet sent
   * - ``PWR_STATUS``
     - ``MACRO_PWR``
     - [2m+1:2m]
     - Power state of macro m (0 to 3) in every bank: 0 on, 1 retention,
       2 off
   * - 
     - ``QSTATE``
     - [9:8]
     - Q-Channel: 0 running, 1 stopping or restarting, 2 quiesced,
       3 denied
   * - ``SF_DAMAGED``
     - 
     - [4b+2:4b], [4b+3]
     - Damaged-set records used in bank b (0 to 3), whole bank damaged

10.5 Error log, counters and interrupt
--------------------------------------

The log and counter fields are given below.

.. list-table::
   :header-rows: 1
   :widths: 20 14 12 54

   * - Register
     - Field
     - Bits
     - Meaning
   * - ``ERR_FIRST``
     - ``KIND``
     - [3:0]
     - ``kh_err_kind_e`` of the first error logged
   * - 
     - ``PORT``
     - [8:4]
     - Node ID of the port (12 for an internal error)
   * - 
     - ``VALID``
     - [31]
     - An error has been captured. Writing 1 clears the capture, and the
       next error is captured.
   * - ``ERR_ADDR_LO``, ``ERR_ADDR_HI``
     - ``ADDR``
     - [31:0], [11:0]
     - Address of the first error, or 0 when the error has none
   * - ``ERR_COUNT``
     - ``COUNT``
     - [31:0]
     - Errors of kind k, saturating at 0xFFFF_FFFF
   * - ``CNT_CTRL``
     - ``ENABLE``
     - [0]
     - Event counters count while set
   * - 
     - ``CLEAR``
     - [1]
     - Writing 1 zeroes every event counter. Reads as 0.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - ``SF_CORR``
     - [0]
     - A corrected SF error
   * - 
     - ``SF_UNCORR``
     - [1]
     - An uncorrectable SF error
   * - 
     - ``PROTOCOL``
     - [2]
     - An error of kinds 2 to 8
   * - 
     - ``SN_RESP_ERR``
     - [3]
     - An SN-F response or data beat with ``resp_err`` not OK, whether
       logged or not, or an error of kind 9
   * - 
     - ``WAY_DONE``
     - [4]
     - A way change finished

Each error event carries the number of errors it stands for (section 11.1),
and ``ERR_COUNT`` k adds the counts of every event of kind k. An event is
counted, and sets its ``IRQ_STATUS`` bit, within three cycles of the cycle
in which it is valid at its unit's port. An SN-F response or data beat with
``resp_err`` not OK sets ``SN_RESP_ERR`` within three cycles of the cycle in
which it is valid at the SN-F port, whether it is logged or not. The first event to arrive while
``ERR_FIRST.VALID`` is clear is captured. Of events that arrive in the same
cycle, the one of the lowest-numbered source (section 13.1) is captured.
Clearing ``VALID`` also zeroes ``KIND``, ``PORT`` and the address. An event
that arrives in the cycle of the clearing write is captured, and an event
that reaches ``ERR_COUNT`` in the cycle of its clearing write is counted
after the clear.

Event counters are 32 bits and wrap. They count the events of every cycle
from the cycle after the write that sets ``ENABLE`` to the cycle of the write
that clears it. After reset they count from the cycle that ends with the
first rising edge at which ``i_rst_n`` is sampled high. Writing ``CLEAR``
zeroes every counter and drops the events of the cycle of the write and
earlier, so counting restarts in the next cycle. A read returns
``CNT_REQ``, ``CNT_SNP`` and ``CNT_WAY_CHANGE`` up to three cycles before its
setup phase, the other event counters up to four, and ``CNT_CYCLES`` up to the
cycle before it.

Each event net is taken at the rising edge of ``i_clk`` that ends its cycle,
as a register samples it. A net that follows an input port combinationally (a
link or SN-F requester enable of ``cg_en_pipe``, for example) therefore
counts with the value that input has at that edge. The events are given
below, each as the nets of section 13.1 or the ports.

==================  ==========================================================
Counter             Adds in each cycle
==================  ==========================================================
``CNT_CYCLES``      1
``CNT_REQ``         Tracker allocations, up to two
``CNT_RETRY``       RetryAck flits valid on ``o_rn_txrsp_flitv``
``CNT_SNP``         Snoops valid on ``o_rnf_txsnp_flitv``, one per target
``CNT_SF_CE``       Bits of ``sf_macro_ce`` set
``CNT_WAY_CHANGE``  Way changes finished
``CNT_CG_TRK``      Bits of ``cg_en_trk`` set
``CNT_CG_BUF``      Bits of ``cg_en_buf`` set
``CNT_CG_PIPE``     Bits of ``cg_en_pipe`` set
==================  ==========================================================

An ``IRQ_STATUS`` bit is set by its cause whatever its enable, and a cause
in the cycle of a clearing write leaves the bit set. ``o_irq`` is registered
and is high in exactly the cycles in which a bit is set in both
``IRQ_STATUS`` and ``IRQ_ENABLE``. It therefore rises in the cycle in which
an enabled cause first reads as set, and falls in the cycle after the access
phase of the write that clears the last such cause or its enable, with no
further access needed.

11 Errors
=========

11.1 Error cases
----------------

Every error is counted in ``ERR_COUNT``, and the first is logged with its
kind, port and address. Each unit reports at most one error event a cycle.
An error that finds a report of its kind already waiting in its unit is
merged into that report. The event's ``count`` field then gives the number
of errors it stands for (1 to 255), and its port and address are those of
the earliest. Errors of different kinds are never merged, and no error is
dropped. The cases and the home node's response are given below.

.. list-table::
   :header-rows: 1
   :widths: 6 26 38 30

   * - Kind
     - Name and cause
     - Response
     - Port and address logged
   * - 0
     - ``EVT_ERR_SF_CORRECTED``, single-bit SF error
     - Corrected, row rewritten, lookup replayed from the corrected row.
       Not visible at the ports.
     - 12, address of the lookup
   * - 1
     - ``EVT_ERR_SF_UNCORRECTED``, double-bit SF error
     - Entry dropped, set recorded as damaged (section 11.2)
     - 12, address of the lookup
   * - 2
     - ``EVT_ERR_NO_CREDIT``, flit without a credit
     - Flit dropped
     - Port, the request address for a REQ flit, else 0
   * - 3
     - ``EVT_ERR_SRC_ID``, ``src_id`` not the port's node ID
     - Flit used as if from the port
     - Port, the request address for a REQ flit, else 0
   * - 4
     - ``EVT_ERR_BAD_REQ``, bad opcode, port, snoopable, size or alignment
     - Comp with NDERR (section 5.2)
     - Port, request address
   * - 5
     - ``EVT_ERR_NO_PCRD``, ``allow_retry`` clear without a credit
     - Comp with NDERR
     - Port, request address
   * - 6
     - ``EVT_ERR_NO_COMP_ACK``, required CompAck not requested
     - Completed normally without waiting
     - Port, request address
   * - 7
     - ``EVT_ERR_STRAY_RSP``, response that matches no transaction
     - Dropped
     - Port, 0
   * - 8
     - ``EVT_ERR_STRAY_DAT``, data that matches no transaction, including a
       CompData from an RN-F that matches no outstanding forward
       (section 6.8)
     - Dropped
     - Port, 0
   * - 9
     - ``EVT_ERR_SN_RESP``, SN-F response or data with ``resp_err`` not OK
     - Passed to the requester's Comp or CompData. Logged only when the
       requester already has its completion (CopyBack, back-invalidation,
       an atomic whose completion was sent first, section 6.10).
     - SN-F port, line address

A stray response or data beat carries a TxnID that matches no transaction,
so no line is known, and the address logged for kinds 7 and 8 is 0 by
definition.

Poisoned data is not an error. It is carried per 64-bit chunk to memory and
to requesters, and an atomic over poisoned bytes writes poisoned NewData and
returns the poisoned InitialData (section 6.10). Data from an RN or SN-F with
``resp_err`` DERR poisons every chunk it contributes to (a merged line,
InitialData, NewData), and CompData built from it carries DERR.

A snoop response may carry ``resp_err`` DERR or NDERR, with or without data.
The worst ``resp_err`` of a flow's snoop responses (NDERR over DERR over OK)
is carried on the requester's completion, Comp or CompData, even where the
snoop data itself only reaches memory. A back-invalidation has no requester,
and an error in its snoop responses is logged as ``EVT_ERR_SN_RESP`` with
port 12 and the line address. Error events carry the byte
address with bits [5:0] zero wherever this section says line address, and
a lookup that finds several damaged entries logs one event.

11.2 Snoop-filter errors
------------------------

Each SF entry is protected by SECDED (section 13.2). A lookup checks every
entry of the rows it reads. A single-bit error is corrected, the row is
written back, and the lookup is replayed from the corrected row, never by
reading the macro again, so a stuck bit cannot loop. Each lookup that reads
the stuck bit logs one corrected error.

A double-bit error leaves the entry's tag unknown. The entry is dropped, and
its bank and set are recorded in that bank's table of four damaged sets, or
the whole bank is marked damaged once the table is full. ``IRQ_STATUS``
bit 1 is set. Every later lookup in a damaged set that finds no entry is a
damaged-set miss (section 6.2). The detecting lookup is itself a
damaged-set miss unless it hits a correct entry. Sweeps follow the same rule.
Records are cleared only by reset.

A parity error on a row's pseudo-LRU bits is not logged. The bits are
treated as zero and rewritten with the row's next write.

12 Targets and measurement
==========================

12.1 Targets
------------

The block's targets are given below. Each is measured by a test under the
conditions of this section, and none is rewritten from a result.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Target
     - Condition
     - Limit
   * - Read bandwidth
     - Every RN-F issues random reads to uncached lines, SN-F latency 40
       cycles
     - At least 85% of the read data bandwidth of the two SN-F ports
   * - Miss latency
     - Unloaded SF miss
     - ReadNoSnp at the SN-F within 6 cycles
   * - Single-owner hit latency
     - Unloaded hit on one U owner
     - Forwarded snoop at the owner within 8 cycles
   * - SF activity, 16 ways
     - Mixed trace at quarter load
     - At most 4.5 macro enables per request
   * - SF activity, 4 ways
     - Mixed trace at quarter load
     - At most 1.3 macro enables per request
   * - Idle gating
     - After the last completion
     - Every tracker, buffer and pipeline enable low within 32 cycles

12.2 Bandwidth
--------------

Every RN-F issues ReadShared with ``qos`` 0 and ``allow_retry`` set to line
addresses drawn at random, each used once, with up to 16 reads outstanding
per RN-F, which is more than the tracker holds. Each RN-F cache holds 256
lines. Once a cache is full, each read is preceded by an Evict of one of its
clean lines, so the Evict traffic of a steady state is included. The SN-F
models return the first data beat 40 cycles after the cycle in which the
ReadNoSnp flit is valid at their port, and the second beat in the next
cycle, and apply no backpressure. Every partner grants 15 credits per
channel and returns each within one cycle.

The measurement starts 2,000 cycles after every cache is full and lasts
20,000 cycles. The bandwidth is the number of DAT flits received on
``i_sn_rxdat_flitv`` over both ports, divided by twice the cycles measured.
The target is met at 0.85 or more.

12.3 Latency
------------

Latency is measured unloaded: links in RUN, every partner credit available,
the SF initialized, and no flit at any port for the 64 cycles before the
request. Cycle 0 is the cycle in which the REQ flit is valid on
``i_rn_rxreq_flitv``. The miss latency is the number of cycles until the
ReadNoSnp of a ReadShared to a line in no cache is valid on
``o_sn_txreq_flitv``. The single-owner hit latency is the number of cycles
until the snoop of a ReadShared from RN-F 1, to a line that RN-F 0 holds in
UC, is valid on ``o_rnf_txsnp_flitv[0]``. That snoop is
SnpNotSharedDirtyFwd (section 6.8), measured by ``make test
TESTS=test_latency``.

12.4 Snoop-filter activity and the mixed trace
----------------------------------------------

SF activity is the total number of SF macro enables (section 13.1) in the
measured window divided by the number of tracker allocations in it. Every
macro enable counts once per cycle, whether it reads, writes or sweeps. The
way count is set with ``SF_WAY_CTRL.WAYS`` before the trace starts, while no
line is cached.

The mixed trace is fixed as follows, before any result. At quarter load the
request ports together offer one request every four cycles on average: in
each cycle a new request is created with probability 1/4. Its kind is drawn
with the probabilities below, and its port is drawn at random among the
ports of its type.

==================================================  ===========  ===========
Request                                             Port         Share
==================================================  ===========  ===========
ReadShared                                          RN-F         15%
ReadNotSharedDirty                                  RN-F         5%
ReadUnique                                          RN-F         5%
CleanUnique                                         RN-F         5%
WriteBackFull                                       RN-F         10%
Evict                                               RN-F         5%
Atomics, the four kinds equally, 8 bytes, near      RN-F         3%
CleanShared, CleanInvalid, MakeInvalid equally      RN-F         2%
ReadNoSnp and WriteNoSnpFull, non-snoopable         RN-I         35%
ReadOnce                                            RN-I         10%
WriteUniquePtl and WriteUniqueFull                  RN-I         5%
==================================================  ===========  ===========

Snoopable addresses come from a footprint of a quarter of the enabled SF
capacity (8,192 lines with 16 ways and 2,048 with 4 ways in the full build),
drawn once, without repeats, from the lines of the first GiB of the address
space. Non-snoopable addresses come from a footprint of the same size in the
second GiB. An RN-F picks a line in a state that allows the request (section
7.2). When it holds no such line, the request becomes a ReadShared of a
footprint line it does not hold. The seed is 1. The first 2,000 requests are
a warm-up and are not counted, and the next 20,000 are measured.

12.5 Idle gating
----------------

A completion is the last message of a transaction at any port: a Comp,
CompData beat or RetryAck sent, a CompAck received, or an SN-F Comp received
for a write. The last row of a sweep and the last back-invalidation of a
sweep also count. If the last completion is in cycle ``C``, every bit of
``cg_en_trk``, ``cg_en_buf`` and ``cg_en_pipe`` must be low from cycle
``C + 32`` until the next flit, link request or acknowledge change,
SYSCOREQ change, APB select or Q-Channel request arrives. Credit pulses from
partners do not end the window, and the testbench's partners return every
credit within 8 cycles of its flit. The check runs at the end of every test.

13 Test observation points
==========================

13.1 Internal nets
------------------

The testbench reads the nets below inside ``kh_hnf``. They are part of this
specification and are kept under these names.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Net
     - Meaning
   * - ``cg_en_trk[NUM_CTX-1:0]``
     - Clock enable of each tracker context: the entries in bits
       ``NUM_TRK-1`` to 0, then the 16 victim contexts
   * - ``cg_en_buf[NUM_DBUF-1:0]``
     - Clock enable of each line buffer
   * - ``cg_en_pipe``
     - Pipeline enables: bit 0 admission, bits 4 to 1 SF banks 0 to 3,
       bit 5 snoop unit, bits 7 and 6 SN-F requesters 1 and 0, bit 8
       atomic unit, bit 9 link ingress (the OR of the enables of every
       receive channel and of the link's error collector), bit 10 link
       egress, bit 11 exclusive monitor, bit 12 tracker shared logic, bit 13
       line-buffer shared logic, bit 14 SF shared logic (victim buffer, sweep
       control, arbiters), bit 15 register block (error log and counters),
       bit 16 memory requester error report. The testbench checks the whole
       vector, whatever its width.
   * - ``sf_macro_ce[SF_BANKS*SF_MACROS-1:0]``
     - Bit ``4*b + m`` is high in each cycle in which macro ``m`` of bank
       ``b`` is enabled
   * - ``cfg.sf_ways``
     - Forced way count read by the power manager (0: 16, 1: 8, 2: 4
       ways), driven from ``SF_WAY_CTRL.WAYS``. The testbench may also force
       it while reset is asserted to run the trace at 8 or 4 ways, which
       the SF then uses from the end of its initialization sweep.
   * - ``cfg.amo_region``
     - Atomic regions read by admission, driven from ``AMO_BASE`` and
       ``AMO_MASK``. The testbench may force it in place of register
       writes, also under traffic. Each atomic takes its region in the
       cycle it is admitted.
   * - ``trk_valid[NUM_TRK-1:0]``
     - Bit ``i`` is high while tracker entry ``i`` is allocated, from the
       cycle after its allocation up to and including its release cycle
   * - ``trk_lkup_req[NUM_TRK-1:0]``
     - Bit ``i`` is high in each cycle in which entry ``i`` asks for an SF
       lookup that its bank has not yet accepted
   * - ``sf_lkup_valid[SF_BANKS-1:0]``, ``sf_lkup[SF_BANKS-1:0]``,
       ``sf_lkup_ready[SF_BANKS-1:0]``
     - Lookup handshake of each SF bank. A lookup is accepted in a cycle in
       which valid and ready are both high, and ``sf_lkup[b].ctx`` names
       the entry
   * - ``connected[NUM_RNF-1:0]``
     - Nodes whose presence bits count and which are snooped (section 9.1)
   * - ``sweep_valid``, ``sweep``, ``sweep_ready``
     - Sweep request handshake (``kh_sweep_req_t``), one sweep at a time
   * - ``sweep_done``
     - High for one cycle when a sweep has finished in every bank. It
       counts as a completion for idle gating.
   * - ``macro_read[3:0]``, ``macro_alloc[3:0]``, ``macro_pwr[3:0]``
     - Macros read by lookups, macros new entries may be allocated in, and
       the power state of each macro (``kh_macro_pwr_e``), the same in
       every bank
   * - ``sf_ways``, ``way_busy``, ``way_change``
     - Current way count (coded as ``cfg.sf_ways``), a step in progress,
       and a one-cycle event when a step has finished
   * - ``sf_occupancy``
     - SF occupancy (section 9.2)
   * - ``quiesce``, ``qstate``
     - Transmit links held in STOP and activations refused, and the
       Q-Channel state (section 9.4)
   * - ``err_valid[6:0]``, ``err[6:0]``
     - Error events (``kh_err_evt_t``) raised by the units, each valid for
       one cycle: 0 links, 1 admission, 2 tracker, 3 snoop filter, 4 snoop
       unit, 5 memory requester, 6 line buffers. The kind, port and address
       follow section 11.1, and ``count`` is the number of errors the event
       stands for.

Lookups of one SF bank are granted round-robin over the tracker entries, so
while a lookup waits each other entry is accepted by that bank at most once.
A lookup is accepted at most 5 x (``NUM_TRK`` + 4) cycles after the first
cycle in which its bit of ``trk_lkup_req`` is high, under any traffic: 340
cycles, or 100 in the reduced build. At most ``NUM_TRK`` - 1 other lookups
go ahead of it behind a full bank queue of 4, a bank spends at most four
cycles on one lookup (when it repairs a row), and a background sweep takes
at most one bank slot per four lookups. With no row repair and no sweep a
bank takes two cycles per lookup, and the wait is at most
2 x (``NUM_TRK`` + 4) cycles (136, or 40 reduced). The assertion
``a_lkup_wait_bound`` in ``kh_hnf`` checks the first figure. The count
starts in the cycle the bit rises and ends in the cycle of the accepting
handshake, whose ``ctx`` is the entry. A replayed lookup raises its bit
again and starts a new count.

The SF RAM model of macro ``m`` in bank ``b`` is
``u_sf.g_bank[b].u_bank.g_macro[m].u_ram``. It provides two tasks:

* ``inject_flip(row, bit)`` inverts one stored bit.
* ``inject_stuck(row, bit, value, enable)`` makes the bit read as ``value``
  while ``enable`` is 1, whatever is written. A call with ``enable`` 0
  removes it.

13.2 Snoop-filter row layout
----------------------------

The SF row of a line is in bank ``addr[7:6]`` at row ``addr[16:8]`` (reduced
build ``addr[13:8]``), and its tag is ``addr[43:17]`` (reduced
``addr[43:14]``). Way ``w`` is held in macro ``w / 4`` at position ``w % 4``
of the row. The row (``kh_sf_row_t``) is laid out as follows.

=================  ============  ============  ============================
Field              Full          Reduced       Meaning
=================  ============  ============  ============================
``plru_parity``    [175]         [187]         Even parity of ``plru``
``plru``           [174:172]     [186:184]     In-row pseudo-LRU
``way[3]``         [171:129]     [183:138]     Entry with code, position 3
``way[2]``         [128:86]      [137:92]      Position 2
``way[1]``         [85:43]       [91:46]       Position 1
``way[0]``         [42:0]        [45:0]        Position 0
=================  ============  ============  ============================

Each way (``kh_sf_entry_ecc_t``) holds the check bits above the entry. The
entry bits are numbered from bit 0 of the way, as below.

===============  ============  ============  ==============================
Field            Full          Reduced       Meaning
===============  ============  ============  ==============================
``ecc``          [42:36]       [45:39]       SECDED check bits
``tag``          [35:9]        [38:9]        Line address above the row
``presence``     [8:1]         [8:1]         Bit n for RN-F n
``uniq``         [0]           [0]           1 for state U, 0 for S
===============  ============  ============  ==============================

The SECDED code covers the ``SF_DATA_W`` entry bits (36, or 39 in the
reduced build). Entry bit ``i`` takes codeword position ``p(i)``, the
``(i+1)``-th integer from 3 upward that is not a power of two (3, 5, 6, 7, 9
and so on, up to 42, or 45 in the reduced build). Check bit ``ecc[k]``, for
``k`` from 0 to 5, is the XOR of every entry bit whose position has bit
``k`` set. ``ecc[6]`` is the XOR of every entry bit and ``ecc[5:0]``. On a
read, the syndrome ``s`` is the recomputed ``ecc[5:0]`` XOR the stored one,
and ``P`` is the XOR of all stored entry and check bits. ``P`` = 0 and ``s``
= 0 is a clean entry. ``P`` = 1 is a single error: in ``ecc[6]`` when ``s``
= 0, in ``ecc[k]`` when ``s`` = 2\ :sup:`k`, or in entry bit ``i`` when ``s``
= ``p(i)``. It is corrected. ``P`` = 0 with ``s`` not 0, or ``P`` = 1 with
``s`` matching no position, is uncorrectable. An all-zero way is a valid
codeword for an empty entry, and the initialization sweep writes every row
as zero.

An entry is allocated in the lowest-numbered free way among the enabled
ways. When none is free the victim is chosen by pseudo-LRU in two levels,
first the macro by three bits per set kept in flops, then the position by
the row's ``plru`` bits. Each level is a 3-bit tree: bit 0 chooses positions
2 and 3 when set and 0 and 1 when clear, bit 1 chooses 1 over 0 and bit 2
chooses 3 over 2. With 8 ways only macros 0 and 1 are chosen (bit 0 taken as
0), and with 4 ways only macro 0. When an entry is written (allocated or
changed), both levels are updated to point away from it: bit 0 becomes the
inverse of bit 1 of its index, and the bit below it (bit 1 for indices 0 and
1, bit 2 for 2 and 3) becomes the inverse of bit 0 of its index. A hit
that changes no entry updates the macro level in the same way and leaves the
row's ``plru`` bits unchanged, so it writes no macro. A miss that allocates
nothing changes no pseudo-LRU bit.

14 Features not yet built
=========================

Every feature of this specification is built.
