.. ============================================================================
.. architecture.rst  Kashan-HNF microarchitecture
.. ============================================================================

==========================
Kashan-HNF Microarchitecture
==========================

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

9.2 kh_link
-----------

All link and channel ports of ``kh_hnf`` above (except SYSCOREQ, SYSCOACK),
plus the core side below.

Ingress toward the core:

* ``o_req_valid[NUM_RN]``, ``o_req_flit[NUM_RN]``, ``i_req_ready[NUM_RN]``
  (handshake, to ``kh_admit``)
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
* ``i_mem_dat_valid[NUM_SNF]``, ``i_mem_dat_flit[NUM_SNF]``, ``o_mem_dat_ready[NUM_SNF]``
  (routed to the RN port given by ``tgt_id``)
* ``i_buf_dat_valid``, ``i_buf_dat_flit``, ``o_buf_dat_ready`` (routed by ``tgt_id``)
* ``i_snp_valid[NUM_RNF]``, ``i_snp_flit[NUM_RNF]``, ``o_snp_ready[NUM_RNF]``
* ``i_sn_req_valid[NUM_SNF]``, ``i_sn_req_flit[NUM_SNF]``, ``o_sn_req_ready[NUM_SNF]``
* ``i_sn_dat_valid[NUM_SNF]``, ``i_sn_dat_flit[NUM_SNF]``, ``o_sn_dat_ready[NUM_SNF]``

Status:

* ``o_rn_rx_run[NUM_RN]``: receive link of the port is in RUN
* ``o_links_stopped``: every link in STOP with its credits returned
* ``o_idle``: no flit held in any ingress or egress FIFO
* ``o_cg_en_ingress``, ``o_cg_en_egress``: clock enables

9.3 kh_admit
------------

* ``i_cfg`` (``kh_cfg_t``)
* ``i_enable``: requests are taken only while high (snoop filter initialized)
* ``i_req_valid[NUM_RN]``, ``i_req_flit[NUM_RN]``, ``o_req_ready[NUM_RN]``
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
* ``o_vb_busy[NUM_VB]``: back-invalidation of the victim has started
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

Line buffers:

* ``o_buf_alloc_valid``, ``o_buf_alloc`` (``kh_buf_alloc_t``),
  ``i_buf_alloc_gnt``: granted in the same cycle or not at all
* ``o_buf_free_valid``, ``o_buf_free_ctx`` (event): frees every buffer of the context
* ``o_buf_send_valid``, ``o_buf_send`` (``kh_buf_send_t``), ``i_buf_send_ready``
* ``i_dat_evt_valid``, ``i_dat_evt`` (``kh_dat_evt_t``, event): a beat written
* ``i_sent_evt_valid``, ``i_sent_evt`` (``kh_sent_evt_t``, event): last beat
  of a buffer read has left

Responses:

* ``o_rsp_valid[NUM_RN]``, ``o_rsp_flit[NUM_RN]``, ``i_rsp_ready[NUM_RN]``
* ``i_rsp_valid[NUM_RN]``, ``i_rsp_flit[NUM_RN]`` (event): CompAck is taken here

Status: ``o_busy``, ``o_entry_cg_en[NUM_TRK]``

9.5 kh_sf
---------

* ``i_cfg`` (``kh_cfg_t``, way count), ``i_connected[NUM_RNF]``
* ``i_lkup_valid[SF_BANKS]``, ``i_lkup[SF_BANKS]``, ``o_lkup_ready[SF_BANKS]``
* ``o_res_valid[SF_BANKS]``, ``o_res[SF_BANKS]`` (event)
* ``o_victim_valid``, ``o_victim`` (event, at most one a cycle)
* ``i_vb_busy[NUM_VB]``, ``i_vb_free_valid``, ``i_vb_free``
* ``o_ready``: initialization sweep finished
* ``o_busy``, ``o_macro_ce[SF_BANKS*SF_MACROS]`` (macro enables this cycle),
  ``o_cg_en_bank[SF_BANKS]``

The bank is instantiated as ``g_bank[b].u_bank`` and its macros as
``g_macro[m].u_ram`` inside it, so that the testbench can reach the RAM
models for error injection.

9.6 kh_snp
----------

* ``i_connected[NUM_RNF]``
* ``i_req_valid``, ``i_req`` (``kh_snp_req_t``), ``o_req_ready``
* ``o_snp_valid[NUM_RNF]``, ``o_snp_flit[NUM_RNF]``, ``i_snp_ready[NUM_RNF]``
* ``i_rsp_valid[NUM_RN]``, ``i_rsp_flit[NUM_RN]`` (event, snoop responses)
* ``i_dat_evt_valid``, ``i_dat_evt`` (event, snoop data beats)
* ``o_done_valid``, ``o_done`` (``kh_snp_done_t``, event)
* ``o_outstanding[NUM_RNF]``: a snoop to the node is unanswered
* ``o_busy``, ``o_cg_en``

9.7 kh_mem
----------

* ``i_rd_valid``, ``i_rd`` (``kh_mem_rd_t``), ``o_rd_ready``
* ``i_dec_valid``, ``i_dec`` (``kh_mem_dec_t``, event)
* ``i_wr_valid``, ``i_wr`` (``kh_mem_wr_t``), ``o_wr_ready``
* ``o_rd_evt_valid[NUM_SNF]``, ``o_rd_evt[NUM_SNF]``,
  ``o_wr_evt_valid[NUM_SNF]``, ``o_wr_evt[NUM_SNF]`` (events)
* ``o_sn_req_valid[NUM_SNF]``, ``o_sn_req_flit[NUM_SNF]``, ``i_sn_req_ready[NUM_SNF]``
* ``i_sn_rsp_valid[NUM_SNF]``, ``i_sn_rsp_flit[NUM_SNF]`` (event)
* ``i_sn_dat_valid[NUM_SNF]``, ``i_sn_dat_flit[NUM_SNF]``, ``o_sn_dat_ready[NUM_SNF]``
* ``o_rn_dat_valid[NUM_SNF]``, ``o_rn_dat_flit[NUM_SNF]``, ``i_rn_dat_ready[NUM_SNF]``:
  CompData for direct memory transfer
* ``o_buf_wr_valid[NUM_SNF]``, ``o_buf_wr_flit[NUM_SNF]`` (TxnID is the
  context), ``i_buf_wr_ready[NUM_SNF]``
* ``o_buf_rd_valid[NUM_SNF]``, ``o_buf_rd[NUM_SNF]`` (``kh_buf_sn_rd_t``),
  ``i_buf_rd_ready[NUM_SNF]``
* ``o_busy``, ``o_cg_en[NUM_SNF]``

9.8 kh_dbuf
-----------

* ``i_alloc_valid``, ``i_alloc``, ``o_alloc_gnt``
* ``i_free_valid``, ``i_free_ctx``
* ``i_dat_valid[NUM_RN]``, ``i_dat_flit[NUM_RN]``, ``o_dat_ready[NUM_RN]``
  (TxnID is the context)
* ``i_mem_wr_valid[NUM_SNF]``, ``i_mem_wr_flit[NUM_SNF]``, ``o_mem_wr_ready[NUM_SNF]``
* ``o_dat_evt_valid``, ``o_dat_evt``
* ``i_send_valid``, ``i_send``, ``o_send_ready``
* ``o_rn_dat_valid``, ``o_rn_dat_flit``, ``i_rn_dat_ready``
* ``i_sn_rd_valid[NUM_SNF]``, ``i_sn_rd[NUM_SNF]``, ``o_sn_rd_ready[NUM_SNF]``
* ``o_sn_dat_valid[NUM_SNF]``, ``o_sn_dat_flit[NUM_SNF]``, ``i_sn_dat_ready[NUM_SNF]``
* ``o_sent_evt_valid``, ``o_sent_evt``
* ``o_busy``, ``o_cg_en[NUM_DBUF]``

9.9 Wrappers
------------

* ``kh_ram_sp #(WIDTH, DEPTH)``: ``i_ce``, ``i_we``, ``i_addr``, ``i_wdata``,
  ``o_rdata`` (one cycle), ``i_retain``, ``i_off``. Flops up to 4,096 bits,
  a macro above. The simulation model corrupts its contents while off and
  provides ``inject_flip(row, bit)`` and ``inject_stuck(row, bit, value,
  enable)`` tasks for error injection.
* ``kh_ram_1r1w #(WIDTH, DEPTH)``: ``i_re``, ``i_raddr``, ``o_rdata``
  (one cycle), ``i_we``, ``i_waddr``, ``i_wdata``.
* ``kh_clkgate``: ``i_clk``, ``i_en``, ``i_test_en``, ``o_gclk``.
* ``kh_sync #(STAGES)``: ``i_clk``, ``i_rst_n``, ``i_d``, ``o_q``.
