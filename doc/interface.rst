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
Where it and the RTL disagree, the RTL is fixed. Internal structure is
described in the microarchitecture document.

The block runs on one clock, ``i_clk``, with one synchronous active-low reset,
``i_rst_n``. Every input is sampled and every output is driven on the rising
edge of ``i_clk``. ``i_qreqn`` is the only asynchronous input and passes
through a two-stage synchronizer.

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

===============================================  =====================
Parameter                                        Value
===============================================  =====================
RN-F / RN-I / SN-F ports                         8 / 4 / 2
SF ways, banks, macros per bank                  16, 4, 4
Victim buffer entries (``NUM_VB``)               16
Line buffers (``NUM_DBUF``)                      32
Outstanding reads and writes per SN-F port       32
Physical address (``PA_W``)                      44 bits
Line size                                        64 bytes, two beats
Data beat (``DATA_W``)                           256 bits
Credits granted per receive channel              4 (``LINK_CREDITS``)
Credits accepted per transmit channel            15 (``LINK_CREDITS_MAX``)
===============================================  =====================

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
     - Q-Channel activity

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

The home node grants 4 credits on each receive channel, one per ingress slot,
and grants a credit again when its slot is freed. No flit is ever dropped for
lack of space. It accepts up to 15 credits per transmit channel. A partner
must never hold more than 15 credits outstanding on one channel, and a
sixteenth is ignored.

A flit that arrives on a channel whose transmitter holds no credit is
dropped and logged as ``EVT_ERR_NO_CREDIT``. A flit whose ``src_id`` differs
from the node ID of its port is logged as ``EVT_ERR_SRC_ID`` and is used as
if it came from that port. ``tgt_id`` is ignored on inbound flits, except on
a forwarded ``DAT_COMP_DATA`` (section 6.8).

RN ports must accept read data and return DAT credits without depending on
any other channel. The home node keeps a two-beat egress FIFO per RN DAT
port, and a slow RN delays other traffic from the same SN-F port but can
never deadlock it.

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
The receiver drops return flits without logging them. It stops granting
credits in DEACTIVATE and lowers its acknowledge once every credit it granted
has come back, as a flit or as a return flit, so both sides restart from
zero. A flit that uses a credit in DEACTIVATE is processed normally.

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
=========================================  ===================================

Flits, credit pulses and APB accesses presented while ``i_rst_n`` is low are
ignored, and an APB access in progress when reset is asserted is abandoned.
Reset needs to be held low for only one rising edge of ``i_clk``, and may be
asserted in any cycle, including in the middle of traffic.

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
their ingress FIFOs, never lost or retried, and are admitted once the sweep
has finished. Responses and data have no transaction to match at that time.
An APB access in the first cycle after reset completes normally. SYSCOACK is
not raised before the sweep has finished.
