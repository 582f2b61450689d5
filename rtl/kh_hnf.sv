// =============================================================================
// kh_hnf.sv  Kashan-HNF coherent home node top level
// =============================================================================

module kh_hnf
  import kh_pkg::*;
(
  input  logic                        i_clk,
  input  logic                        i_rst_n,

  // ---------------------------------------------------------------------------
  // RN ports
  // ---------------------------------------------------------------------------

  input  logic         [NUM_RN-1:0]   i_rn_rxlinkactivereq,
  output logic         [NUM_RN-1:0]   o_rn_rxlinkactiveack,
  output logic         [NUM_RN-1:0]   o_rn_txlinkactivereq,
  input  logic         [NUM_RN-1:0]   i_rn_txlinkactiveack,

  input  logic         [NUM_RN-1:0]   i_rn_rxreq_flitv,
  input  kh_req_flit_t [NUM_RN-1:0]   i_rn_rxreq_flit,
  output logic         [NUM_RN-1:0]   o_rn_rxreq_lcrdv,
  input  logic         [NUM_RN-1:0]   i_rn_rxrsp_flitv,
  input  kh_rsp_flit_t [NUM_RN-1:0]   i_rn_rxrsp_flit,
  output logic         [NUM_RN-1:0]   o_rn_rxrsp_lcrdv,
  input  logic         [NUM_RN-1:0]   i_rn_rxdat_flitv,
  input  kh_dat_flit_t [NUM_RN-1:0]   i_rn_rxdat_flit,
  output logic         [NUM_RN-1:0]   o_rn_rxdat_lcrdv,

  output logic         [NUM_RN-1:0]   o_rn_txrsp_flitv,
  output kh_rsp_flit_t [NUM_RN-1:0]   o_rn_txrsp_flit,
  input  logic         [NUM_RN-1:0]   i_rn_txrsp_lcrdv,
  output logic         [NUM_RN-1:0]   o_rn_txdat_flitv,
  output kh_dat_flit_t [NUM_RN-1:0]   o_rn_txdat_flit,
  input  logic         [NUM_RN-1:0]   i_rn_txdat_lcrdv,

  output logic         [NUM_RNF-1:0]  o_rnf_txsnp_flitv,
  output kh_snp_flit_t [NUM_RNF-1:0]  o_rnf_txsnp_flit,
  input  logic         [NUM_RNF-1:0]  i_rnf_txsnp_lcrdv,

  input  logic         [NUM_RNF-1:0]  i_rnf_syscoreq,
  output logic         [NUM_RNF-1:0]  o_rnf_syscoack,

  // ---------------------------------------------------------------------------
  // SN-F ports
  // ---------------------------------------------------------------------------

  output logic         [NUM_SNF-1:0]  o_sn_txlinkactivereq,
  input  logic         [NUM_SNF-1:0]  i_sn_txlinkactiveack,
  input  logic         [NUM_SNF-1:0]  i_sn_rxlinkactivereq,
  output logic         [NUM_SNF-1:0]  o_sn_rxlinkactiveack,

  output logic         [NUM_SNF-1:0]  o_sn_txreq_flitv,
  output kh_req_flit_t [NUM_SNF-1:0]  o_sn_txreq_flit,
  input  logic         [NUM_SNF-1:0]  i_sn_txreq_lcrdv,
  output logic         [NUM_SNF-1:0]  o_sn_txdat_flitv,
  output kh_dat_flit_t [NUM_SNF-1:0]  o_sn_txdat_flit,
  input  logic         [NUM_SNF-1:0]  i_sn_txdat_lcrdv,
  input  logic         [NUM_SNF-1:0]  i_sn_rxrsp_flitv,
  input  kh_rsp_flit_t [NUM_SNF-1:0]  i_sn_rxrsp_flit,
  output logic         [NUM_SNF-1:0]  o_sn_rxrsp_lcrdv,
  input  logic         [NUM_SNF-1:0]  i_sn_rxdat_flitv,
  input  kh_dat_flit_t [NUM_SNF-1:0]  i_sn_rxdat_flit,
  output logic         [NUM_SNF-1:0]  o_sn_rxdat_lcrdv,

  // ---------------------------------------------------------------------------
  // APB, interrupt, Q-Channel
  // ---------------------------------------------------------------------------

  input  logic                        i_psel,
  input  logic                        i_penable,
  input  logic                        i_pwrite,
  input  logic         [11:0]         i_paddr,
  input  logic         [31:0]         i_pwdata,
  input  logic         [3:0]          i_pstrb,
  input  logic         [2:0]          i_pprot,
  output logic         [31:0]         o_prdata,
  output logic                        o_pready,
  output logic                        o_pslverr,

  output logic                        o_irq,

  input  logic                        i_qreqn,
  output logic                        o_qacceptn,
  output logic                        o_qdeny,
  output logic                        o_qactive,

  // ---------------------------------------------------------------------------
  // SF macro power controls
  // ---------------------------------------------------------------------------

  output logic         [SF_MACROS-1:0] o_sf_macro_retain,
  output logic         [SF_MACROS-1:0] o_sf_macro_off
);


  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------

  kh_cfg_t cfg;
  kh_rnf_vec_t connected;

  // Link ingress
  logic         [NUM_RN-1:0]  req_valid;
  kh_req_flit_t [NUM_RN-1:0]  req_flit;
  kh_req_tag_t  [NUM_RN-1:0]  req_tag;
  logic         [NUM_RN-1:0]  req_ready;
  logic         [NUM_RN-1:0]  rsp_valid;
  kh_rsp_flit_t [NUM_RN-1:0]  rsp_flit;
  logic         [NUM_RN-1:0]  dat_valid;
  kh_dat_flit_t [NUM_RN-1:0]  dat_flit;
  logic         [NUM_RN-1:0]  dat_ready;
  logic         [NUM_SNF-1:0] sn_rsp_valid;
  kh_rsp_flit_t [NUM_SNF-1:0] sn_rsp_flit;
  logic         [NUM_SNF-1:0] sn_dat_in_valid;
  kh_dat_flit_t [NUM_SNF-1:0] sn_dat_in_flit;
  logic         [NUM_SNF-1:0] sn_dat_in_ready;

  // Link egress
  logic         [NUM_RN-1:0]  admit_rsp_valid;
  kh_rsp_flit_t [NUM_RN-1:0]  admit_rsp_flit;
  logic         [NUM_RN-1:0]  admit_rsp_ready;
  logic         [NUM_RN-1:0]  pocq_rsp_valid;
  kh_rsp_flit_t [NUM_RN-1:0]  pocq_rsp_flit;
  logic         [NUM_RN-1:0]  pocq_rsp_ready;
  logic         [NUM_SNF-1:0] mem_dat_valid;
  kh_dat_flit_t [NUM_SNF-1:0] mem_dat_flit;
  kh_dmt_count_t [NUM_SNF-1:0] mem_dat_count;
  logic          [ NUM_RN-1:0] fwd_pop;
  logic         [NUM_RN-1:0] buf_dat_valid;
  kh_dat_flit_t [NUM_RN-1:0] buf_dat_flit;
  kh_dmt_count_t              buf_dat_count;
  logic         [NUM_RNF-1:0] snp_valid;
  kh_snp_flit_t [NUM_RNF-1:0] snp_flit;
  logic         [NUM_RNF-1:0] snp_ready;
  logic         [NUM_SNF-1:0] sn_req_valid;
  kh_req_flit_t [NUM_SNF-1:0] sn_req_flit;
  logic         [NUM_SNF-1:0] sn_req_ready;
  logic         [NUM_SNF-1:0] sn_dat_out_valid;
  kh_dat_flit_t [NUM_SNF-1:0] sn_dat_out_flit;
  logic         [NUM_SNF-1:0] sn_dat_out_ready;

  // Admission
  logic      [1:0]     alloc_valid;
  kh_alloc_t [1:0]     alloc;
  logic      [TRK_W:0] free_cnt;
  logic      [TRK_W:0] low_cnt;
  logic      [TRK_W:0] closing_cnt;

  // Snoop filter
  logic          [SF_BANKS-1:0] sf_lkup_valid;
  kh_sf_lkup_t   [SF_BANKS-1:0] sf_lkup;
  logic          [SF_BANKS-1:0] sf_lkup_ready;
  logic          [SF_BANKS-1:0] sf_res_valid;
  kh_sf_res_t    [SF_BANKS-1:0] sf_res;
  logic                         sf_victim_valid;
  kh_sf_victim_t                sf_victim;
  kh_line_t [kh_sf_pkg::SF_VICTIM_COPIES-1:0] sf_victim_line_copy;
  logic          [NUM_VB-1:0]   vb_busy;
  logic          [NUM_VB-1:0]   vb_in_use;
  logic                         vb_free_valid;
  logic          [VB_W-1:0]     vb_free;
  logic                         sf_ready;
  logic                         sweep_valid;
  kh_sweep_req_t                sweep;
  logic                         sweep_ready;
  logic                         sweep_done;
  logic          [SF_MACROS-1:0] macro_alloc;
  logic          [SF_MACROS-1:0] macro_read;
  kh_macro_pwr_e [SF_MACROS-1:0] macro_pwr;

  // Memory
  logic                       mem_rd_valid;
  kh_mem_rd_t                 mem_rd;
  logic                       mem_rd_ready;
  logic                       mem_dec_valid;
  kh_mem_dec_t                mem_dec;
  logic                       mem_wr_valid;
  kh_mem_wr_t                 mem_wr;
  logic                       mem_wr_ready;
  logic         [NUM_SNF-1:0] mem_rd_evt_valid;
  kh_mem_evt_t  [NUM_SNF-1:0] mem_rd_evt;
  logic         [NUM_SNF-1:0] mem_wr_evt_valid;
  kh_mem_evt_t  [NUM_SNF-1:0] mem_wr_evt;
  logic          [NUM_SNF-1:0] mem_buf_wr_valid;
  kh_dat_flit_t  [NUM_SNF-1:0] mem_buf_wr_flit;
  logic          [NUM_SNF-1:0] mem_buf_wr_ready;
  logic          [NUM_SNF-1:0] mem_buf_rd_valid;
  kh_buf_sn_rd_t [NUM_SNF-1:0] mem_buf_rd;
  logic          [NUM_SNF-1:0] mem_buf_rd_ready;

  // Snoops
  logic         snp_req_valid;
  kh_snp_req_t  snp_req;
  logic         snp_req_ready;
  logic         snp_done_valid;
  kh_snp_done_t snp_done;

  // Line buffers
  logic          buf_alloc_valid;
  kh_buf_alloc_t buf_alloc;
  logic          buf_alloc_gnt;
  logic          [NUM_RN-1:0] buf_crd_room;
  logic          [NUM_RN-1:0] buf_crd_take;
  kh_crd_back_t               buf_crd_back;
  logic          buf_free_valid;
  kh_ctx_t       buf_free_ctx;
  logic          buf_send_valid;
  kh_buf_send_t  buf_send;
  logic          buf_send_ready;
  logic          dat_evt_valid;
  kh_dat_evt_t   dat_evt;
  logic          sent_evt_valid;
  kh_sent_evt_t  sent_evt;
  logic [DBUF_W:0] dbuf_used;

  // Register block
  kh_status_t        status;
  logic [VB_W:0]     vb_used;
  logic [NUM_RN-1:0] evt_retry;
  logic [NUM_RNF-1:0] evt_snp;
  logic              evt_way_change;
  logic              evt_sn_err;

  // Atomic unit and line buffers
  logic          amo_rd_valid;
  kh_buf_ref_t   amo_rd;
  logic          amo_rd_ready;
  logic          amo_rd_data_valid;
  kh_buf_beat_t  amo_rd_data;
  logic          amo_wr_valid;
  kh_buf_ref_t   amo_wr;
  kh_buf_beat_t  amo_wr_data;
  logic          amo_wr_ready;
  logic          amo_req_valid;
  kh_amo_req_t   amo_req;
  logic          amo_req_ready;
  logic          amo_done_valid;
  kh_ctx_t       amo_done_ctx;

  // Status and observation. The power manager and register block will read
  // these, and the testbench reads the enables today.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CTX-1:0]              cg_en_trk;
  logic [NUM_TRK-1:0]              trk_valid;
  logic [NUM_TRK-1:0]              trk_lkup_req;
  logic [NUM_DBUF-1:0]             cg_en_buf;
  logic [NUM_PIPE_CG-1:0]          cg_en_pipe;
  logic [SF_BANKS*SF_MACROS-1:0]   sf_macro_ce;
  logic [NUM_RN-1:0]               rn_rx_run;
  logic                            links_stopped;
  logic                            link_idle;
  logic                            cg_en_ingress;
  logic                            cg_en_egress;
  logic                            admit_cg_en;
  logic [SF_BANKS-1:0]             sf_cg_en_bank;
  logic                            snp_cg_en;
  logic [NUM_SNF-1:0]              mem_cg_en;
  logic                            mem_cg_en_shared;
  logic                            dbuf_cg_en_shared;
  logic [NUM_RN-1:0]               buf_send_room;
  logic                            amo_cg_en;
  logic                            excl_cg_en;
  logic                            sf_cg_en_shared;
  logic                            regs_cg_en;
  logic                            amo_busy;
  logic                            admit_busy;
  logic                            pocq_busy;
  logic                            pocq_cg_en;
  logic                            sf_busy;
  logic                            snp_busy;
  logic                            mem_busy;
  logic [NUM_RN-1:0]               mem_amo_busy;
  logic                            dbuf_busy;

  logic        [NUM_ERR_SRC-1:0] err_valid;
  kh_err_evt_t [NUM_ERR_SRC-1:0] err;
  kh_rnf_vec_t                   snp_outstanding;
  kh_rnf_vec_t                   snp_pending;
  // Cycle in which an atomic's new line value becomes visible, per entry,
  // for the exclusive monitor
  logic        [NUM_TRK-1:0]     amo_visible;
  logic                          excl_req_valid;
  kh_excl_req_t                  excl_req;
  logic                          excl_set;
  logic                          excl_done_valid;
  kh_excl_done_t                 excl_done;
  logic                          excl_any;

  // Power and link status for the register block and counters
  logic                          quiesce;
  kh_link_state_e [NUM_RN-1:0]   rn_rx_link;
  kh_link_state_e [NUM_RN-1:0]   rn_tx_link;
  kh_link_state_e [NUM_SNF-1:0]  sn_rx_link;
  kh_link_state_e [NUM_SNF-1:0]  sn_tx_link;
  logic                          links_rx_stopped;
  logic                          links_tx_stopped;
  logic [SF_OCC_W-1:0]           sf_occupancy;
  logic [SF_BANKS-1:0][2:0]      sf_damaged_used;
  logic [SF_BANKS-1:0]           sf_damaged_bank;
  logic                          sf_sweep_busy;
  logic                          way_change;
  logic [1:0]                    sf_ways;
  logic                          way_busy;
  kh_rnf_vec_t                   disconnecting;
  kh_qstate_e                    qstate;
  logic                          pwr_sweep_busy;
  /* verilator lint_on UNUSEDSIGNAL */


  assign cg_en_pipe = {mem_cg_en_shared, regs_cg_en, sf_cg_en_shared, dbuf_cg_en_shared, pocq_cg_en,
                       excl_cg_en, cg_en_egress, cg_en_ingress, amo_cg_en, mem_cg_en, snp_cg_en,
                       sf_cg_en_bank, admit_cg_en};

  // ---------------------------------------------------------------------------
  // Links
  // ---------------------------------------------------------------------------

  kh_link u_link (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_rn_rxlinkactivereq (i_rn_rxlinkactivereq),
    .o_rn_rxlinkactiveack (o_rn_rxlinkactiveack),
    .o_rn_txlinkactivereq (o_rn_txlinkactivereq),
    .i_rn_txlinkactiveack (i_rn_txlinkactiveack),
    .i_rn_rxreq_flitv     (i_rn_rxreq_flitv),
    .i_rn_rxreq_flit      (i_rn_rxreq_flit),
    .o_rn_rxreq_lcrdv     (o_rn_rxreq_lcrdv),
    .i_rn_rxrsp_flitv     (i_rn_rxrsp_flitv),
    .i_rn_rxrsp_flit      (i_rn_rxrsp_flit),
    .o_rn_rxrsp_lcrdv     (o_rn_rxrsp_lcrdv),
    .i_rn_rxdat_flitv     (i_rn_rxdat_flitv),
    .i_rn_rxdat_flit      (i_rn_rxdat_flit),
    .o_rn_rxdat_lcrdv     (o_rn_rxdat_lcrdv),
    .o_rn_txrsp_flitv     (o_rn_txrsp_flitv),
    .o_rn_txrsp_flit      (o_rn_txrsp_flit),
    .i_rn_txrsp_lcrdv     (i_rn_txrsp_lcrdv),
    .o_rn_txdat_flitv     (o_rn_txdat_flitv),
    .o_rn_txdat_flit      (o_rn_txdat_flit),
    .i_rn_txdat_lcrdv     (i_rn_txdat_lcrdv),
    .o_rnf_txsnp_flitv    (o_rnf_txsnp_flitv),
    .o_rnf_txsnp_flit     (o_rnf_txsnp_flit),
    .i_rnf_txsnp_lcrdv    (i_rnf_txsnp_lcrdv),
    .o_sn_txlinkactivereq (o_sn_txlinkactivereq),
    .i_sn_txlinkactiveack (i_sn_txlinkactiveack),
    .i_sn_rxlinkactivereq (i_sn_rxlinkactivereq),
    .o_sn_rxlinkactiveack (o_sn_rxlinkactiveack),
    .o_sn_txreq_flitv     (o_sn_txreq_flitv),
    .o_sn_txreq_flit      (o_sn_txreq_flit),
    .i_sn_txreq_lcrdv     (i_sn_txreq_lcrdv),
    .o_sn_txdat_flitv     (o_sn_txdat_flitv),
    .o_sn_txdat_flit      (o_sn_txdat_flit),
    .i_sn_txdat_lcrdv     (i_sn_txdat_lcrdv),
    .i_sn_rxrsp_flitv     (i_sn_rxrsp_flitv),
    .i_sn_rxrsp_flit      (i_sn_rxrsp_flit),
    .o_sn_rxrsp_lcrdv     (o_sn_rxrsp_lcrdv),
    .i_sn_rxdat_flitv     (i_sn_rxdat_flitv),
    .i_sn_rxdat_flit      (i_sn_rxdat_flit),
    .o_sn_rxdat_lcrdv     (o_sn_rxdat_lcrdv),
    .o_req_valid          (req_valid),
    .o_req_flit           (req_flit),
    .o_req_tag            (req_tag),
    .i_req_ready          (req_ready),
    .o_rsp_valid          (rsp_valid),
    .o_rsp_flit           (rsp_flit),
    .o_dat_valid          (dat_valid),
    .o_dat_flit           (dat_flit),
    .i_dat_ready          (dat_ready),
    .o_sn_rsp_valid       (sn_rsp_valid),
    .o_sn_rsp_flit        (sn_rsp_flit),
    .o_sn_dat_valid       (sn_dat_in_valid),
    .o_sn_dat_flit        (sn_dat_in_flit),
    .i_sn_dat_ready       (sn_dat_in_ready),
    .i_admit_rsp_valid    (admit_rsp_valid),
    .i_admit_rsp_flit     (admit_rsp_flit),
    .o_admit_rsp_ready    (admit_rsp_ready),
    .i_pocq_rsp_valid     (pocq_rsp_valid),
    .i_pocq_rsp_flit      (pocq_rsp_flit),
    .o_pocq_rsp_ready     (pocq_rsp_ready),
    .i_mem_dat_valid      (mem_dat_valid),
    .i_mem_dat_flit       (mem_dat_flit),
    .o_mem_dat_count      (mem_dat_count),
    .o_fwd_pop            (fwd_pop),
    .i_buf_dat_valid      (buf_dat_valid),
    .i_buf_dat_flit       (buf_dat_flit),
    .o_buf_dat_count      (buf_dat_count),
    .i_buf_crd_take       (buf_crd_take),
    .i_buf_crd_back       (buf_crd_back),
    .o_buf_crd_room       (buf_crd_room),
    .i_snp_valid          (snp_valid),
    .i_snp_flit           (snp_flit),
    .o_snp_ready          (snp_ready),
    .i_sn_req_valid       (sn_req_valid),
    .i_sn_req_flit        (sn_req_flit),
    .o_sn_req_ready       (sn_req_ready),
    .i_sn_dat_valid       (sn_dat_out_valid),
    .i_sn_dat_flit        (sn_dat_out_flit),
    .o_sn_dat_ready       (sn_dat_out_ready),
    .i_qos_high_min       (cfg.qos_high_min),
    .i_quiesce            (quiesce),
    .o_rn_rx_link         (rn_rx_link),
    .o_rn_tx_link         (rn_tx_link),
    .o_sn_rx_link         (sn_rx_link),
    .o_sn_tx_link         (sn_tx_link),
    .o_rx_stopped         (links_rx_stopped),
    .o_tx_stopped         (links_tx_stopped),
    .o_rn_rx_run          (rn_rx_run),
    .o_links_stopped      (links_stopped),
    .o_idle               (link_idle),
    .o_cg_en_ingress      (cg_en_ingress),
    .o_cg_en_egress       (cg_en_egress),
    .o_err_valid          (err_valid[0]),
    .o_err                (err[0])
  );

  // ---------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------

  kh_admit u_admit (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (cfg),
    .i_enable      (sf_ready),
    .i_req_valid   (req_valid),
    .i_req_flit    (req_flit),
    .i_req_tag     (req_tag),
    .o_req_ready   (req_ready),
    .o_alloc_valid (alloc_valid),
    .o_alloc       (alloc),
    .i_free_cnt    (free_cnt),
    .i_low_cnt     (low_cnt),
    .i_closing_cnt (closing_cnt),
    .o_rsp_valid   (admit_rsp_valid),
    .o_rsp_flit    (admit_rsp_flit),
    .i_rsp_ready   (admit_rsp_ready),
    .o_busy        (admit_busy),
    .o_cg_en       (admit_cg_en),
    .o_err_valid   (err_valid[1]),
    .o_err         (err[1])
  );

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------

  kh_pocq #(
    .VICTIM_COPIES(kh_sf_pkg::SF_VICTIM_COPIES)
  ) u_pocq (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_alloc_valid      (alloc_valid),
    .i_alloc            (alloc),
    .o_free_cnt         (free_cnt),
    .o_low_cnt          (low_cnt),
    .o_closing_cnt      (closing_cnt),
    .o_sf_lkup_valid    (sf_lkup_valid),
    .o_sf_lkup          (sf_lkup),
    .i_sf_lkup_ready    (sf_lkup_ready),
    .i_sf_res_valid     (sf_res_valid),
    .i_sf_res           (sf_res),
    .i_sf_victim_valid  (sf_victim_valid),
    .i_sf_victim        (sf_victim),
    .i_sf_victim_line_copy(sf_victim_line_copy),
    .o_vb_busy          (vb_busy),
    .o_vb_used          (vb_in_use),
    .o_vb_free_valid    (vb_free_valid),
    .o_vb_free          (vb_free),
    .o_mem_rd_valid     (mem_rd_valid),
    .o_mem_rd           (mem_rd),
    .i_mem_rd_ready     (mem_rd_ready),
    .o_mem_dec_valid    (mem_dec_valid),
    .o_mem_dec          (mem_dec),
    .o_mem_wr_valid     (mem_wr_valid),
    .o_mem_wr           (mem_wr),
    .i_mem_wr_ready     (mem_wr_ready),
    .i_mem_rd_evt_valid (mem_rd_evt_valid),
    .i_mem_rd_evt       (mem_rd_evt),
    .i_mem_wr_evt_valid (mem_wr_evt_valid),
    .i_mem_wr_evt       (mem_wr_evt),
    .o_snp_req_valid    (snp_req_valid),
    .o_snp_req          (snp_req),
    .i_snp_req_ready    (snp_req_ready),
    .i_snp_done_valid   (snp_done_valid),
    .i_snp_done         (snp_done),
    .i_fwd_pop          (fwd_pop),
    .o_snp_pending      (snp_pending),
    .o_buf_alloc_valid  (buf_alloc_valid),
    .o_buf_alloc        (buf_alloc),
    .i_buf_alloc_gnt    (buf_alloc_gnt),
    .i_buf_crd_room     (buf_crd_room),
    .o_buf_free_valid   (buf_free_valid),
    .o_buf_free_ctx     (buf_free_ctx),
    .o_buf_send_valid   (buf_send_valid),
    .o_buf_send         (buf_send),
    .i_buf_send_ready   (buf_send_ready),
    .i_buf_send_room    (buf_send_room),
    .i_amo_busy         (mem_amo_busy),
    .i_dat_evt_valid    (dat_evt_valid),
    .i_dat_evt          (dat_evt),
    .i_sent_evt_valid   (sent_evt_valid),
    .i_sent_evt         (sent_evt),
    .o_rsp_valid        (pocq_rsp_valid),
    .o_rsp_flit         (pocq_rsp_flit),
    .i_rsp_ready        (pocq_rsp_ready),
    .i_rsp_valid        (rsp_valid),
    .i_rsp_flit         (rsp_flit),
    .o_amo_req_valid    (amo_req_valid),
    .o_amo_req          (amo_req),
    .i_amo_req_ready    (amo_req_ready),
    .i_amo_done_valid   (amo_done_valid),
    .i_amo_done_ctx     (amo_done_ctx),
    .o_amo_visible      (amo_visible),
    .o_excl_req_valid   (excl_req_valid),
    .o_excl_req         (excl_req),
    .o_excl_set         (excl_set),
    .i_excl_done_valid  (excl_done_valid),
    .i_excl_done        (excl_done),
    .i_excl_any         (excl_any),
    .o_busy             (pocq_busy),
    .o_cg_en            (pocq_cg_en),
    .o_entry_cg_en      (cg_en_trk),
    .o_entry_valid      (trk_valid),
    .o_lkup_req         (trk_lkup_req),
    .o_err_valid        (err_valid[2]),
    .o_err              (err[2])
  );

  // ---------------------------------------------------------------------------
  // Exclusive monitor
  // ---------------------------------------------------------------------------

  kh_excl u_excl (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_req_valid (excl_req_valid),
    .i_req       (excl_req),
    .i_req_set   (excl_set),
    .o_done_valid(excl_done_valid),
    .o_done      (excl_done),
    .i_connected (connected),
    .o_any_valid (excl_any),
    .o_cg_en     (excl_cg_en)
  );

  // ---------------------------------------------------------------------------
  // Snoop filter
  // ---------------------------------------------------------------------------

  kh_sf #(
    .VICTIM_COPIES(kh_sf_pkg::SF_VICTIM_COPIES)
  ) u_sf (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_connected     (connected),
    .i_macro_read    (macro_read),
    .i_macro_alloc   (macro_alloc),
    .i_macro_pwr     (macro_pwr),
    .i_sweep_valid   (sweep_valid),
    .i_sweep         (sweep),
    .o_sweep_ready   (sweep_ready),
    .o_sweep_done    (sweep_done),
    .o_sweep_busy    (sf_sweep_busy),
    .i_lkup_valid    (sf_lkup_valid),
    .i_lkup          (sf_lkup),
    .o_lkup_ready    (sf_lkup_ready),
    .o_res_valid     (sf_res_valid),
    .o_res           (sf_res),
    .o_victim_valid  (sf_victim_valid),
    .o_victim        (sf_victim),
    .o_victim_line_copy(sf_victim_line_copy),
    .i_vb_busy       (vb_busy),
    .i_vb_free_valid (vb_free_valid),
    .i_vb_free       (vb_free),
    .o_ready         (sf_ready),
    .o_busy          (sf_busy),
    .o_occupancy     (sf_occupancy),
    .o_damaged_used  (sf_damaged_used),
    .o_damaged_bank  (sf_damaged_bank),
    .o_macro_ce      (sf_macro_ce),
    .o_cg_en_bank    (sf_cg_en_bank),
    .o_cg_en_shared  (sf_cg_en_shared),
    .o_err_valid     (err_valid[3]),
    .o_err           (err[3])
  );

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------

  kh_snp u_snp (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_pending       (snp_pending),
    .i_req_valid     (snp_req_valid),
    .i_req           (snp_req),
    .o_req_ready     (snp_req_ready),
    .o_snp_valid     (snp_valid),
    .o_snp_flit      (snp_flit),
    .i_snp_ready     (snp_ready),
    .i_rsp_valid     (rsp_valid),
    .i_rsp_flit      (rsp_flit),
    .i_dat_evt_valid (dat_evt_valid),
    .i_dat_evt       (dat_evt),
    .o_done_valid    (snp_done_valid),
    .o_done          (snp_done),
    .o_outstanding   (snp_outstanding),
    .o_busy          (snp_busy),
    .o_cg_en         (snp_cg_en),
    .o_err_valid     (err_valid[4]),
    .o_err           (err[4])
  );

  // ---------------------------------------------------------------------------
  // Memory requester
  // ---------------------------------------------------------------------------

  kh_mem u_mem (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rd_valid      (mem_rd_valid),
    .i_rd            (mem_rd),
    .o_rd_ready      (mem_rd_ready),
    .i_dec_valid     (mem_dec_valid),
    .i_dec           (mem_dec),
    .i_wr_valid      (mem_wr_valid),
    .i_wr            (mem_wr),
    .o_wr_ready      (mem_wr_ready),
    .o_rd_evt_valid  (mem_rd_evt_valid),
    .o_rd_evt        (mem_rd_evt),
    .o_wr_evt_valid  (mem_wr_evt_valid),
    .o_wr_evt        (mem_wr_evt),
    .o_sn_req_valid  (sn_req_valid),
    .o_sn_req_flit   (sn_req_flit),
    .i_sn_req_ready  (sn_req_ready),
    .i_sn_rsp_valid  (sn_rsp_valid),
    .i_sn_rsp_flit   (sn_rsp_flit),
    .i_sn_dat_valid  (sn_dat_in_valid),
    .i_sn_dat_flit   (sn_dat_in_flit),
    .o_sn_dat_ready  (sn_dat_in_ready),
    .o_rn_dat_valid  (mem_dat_valid),
    .o_rn_dat_flit   (mem_dat_flit),
    .i_rn_dat_count  (mem_dat_count),
    .o_buf_wr_valid  (mem_buf_wr_valid),
    .o_buf_wr_flit   (mem_buf_wr_flit),
    .i_buf_wr_ready  (mem_buf_wr_ready),
    .o_buf_rd_valid  (mem_buf_rd_valid),
    .o_buf_rd        (mem_buf_rd),
    .i_buf_rd_ready  (mem_buf_rd_ready),
    .i_sent_evt_valid(sent_evt_valid),
    .i_sent_evt      (sent_evt),
    .o_amo_busy      (mem_amo_busy),
    .o_busy          (mem_busy),
    .o_cg_en         (mem_cg_en),
    .o_cg_en_shared  (mem_cg_en_shared),
    .o_err_valid     (err_valid[5]),
    .o_err           (err[5])
  );

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------

  kh_dbuf u_dbuf (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_alloc_valid    (buf_alloc_valid),
    .i_alloc          (buf_alloc),
    .o_alloc_gnt      (buf_alloc_gnt),
    .i_free_valid     (buf_free_valid),
    .i_free_ctx       (buf_free_ctx),
    .o_crd_take       (buf_crd_take),
    .o_crd_back       (buf_crd_back),
    .i_dat_valid      (dat_valid),
    .i_dat_flit       (dat_flit),
    .o_dat_ready      (dat_ready),
    .i_mem_wr_valid   (mem_buf_wr_valid),
    .i_mem_wr_flit    (mem_buf_wr_flit),
    .o_mem_wr_ready   (mem_buf_wr_ready),
    .o_dat_evt_valid  (dat_evt_valid),
    .o_dat_evt        (dat_evt),
    .i_send_valid     (buf_send_valid),
    .i_send           (buf_send),
    .o_send_ready     (buf_send_ready),
    // The tracker's send arbiter will take this room
    /* verilator lint_off PINCONNECTEMPTY */
    .o_send_room      (buf_send_room),
    /* verilator lint_on PINCONNECTEMPTY */
    .o_rn_dat_valid   (buf_dat_valid),
    .o_rn_dat_flit    (buf_dat_flit),
    .i_rn_dat_count   (buf_dat_count),
    .i_sn_rd_valid    (mem_buf_rd_valid),
    .i_sn_rd          (mem_buf_rd),
    .o_sn_rd_ready    (mem_buf_rd_ready),
    .o_sn_dat_valid   (sn_dat_out_valid),
    .o_sn_dat_flit    (sn_dat_out_flit),
    .i_sn_dat_ready   (sn_dat_out_ready),
    .o_sent_evt_valid (sent_evt_valid),
    .o_sent_evt       (sent_evt),
    .i_amo_rd_valid     (amo_rd_valid),
    .i_amo_rd           (amo_rd),
    .o_amo_rd_ready     (amo_rd_ready),
    .o_amo_rd_data_valid(amo_rd_data_valid),
    .o_amo_rd_data      (amo_rd_data),
    .i_amo_wr_valid     (amo_wr_valid),
    .i_amo_wr           (amo_wr),
    .i_amo_wr_data      (amo_wr_data),
    .o_amo_wr_ready     (amo_wr_ready),
    .o_busy           (dbuf_busy),
    .o_used           (dbuf_used),
    .o_cg_en          (cg_en_buf),
    .o_cg_en_shared   (dbuf_cg_en_shared),
    .o_err_valid      (err_valid[6]),
    .o_err            (err[6])
  );

  // ---------------------------------------------------------------------------
  // Power manager
  // ---------------------------------------------------------------------------

  kh_pwr u_pwr (
    .i_clk                (i_clk),
    .i_rst_n              (i_rst_n),
    .i_cfg                (cfg),
    .i_syscoreq           (i_rnf_syscoreq),
    .o_syscoack           (o_rnf_syscoack),
    .o_connected          (connected),
    .i_snp_outstanding    (snp_outstanding),
    .o_sweep_valid        (sweep_valid),
    .o_sweep              (sweep),
    .i_sweep_ready        (sweep_ready),
    .i_sweep_done         (sweep_done),
    .o_macro_alloc        (macro_alloc),
    .o_macro_read         (macro_read),
    .o_macro_pwr          (macro_pwr),
    .i_sf_occupancy       (sf_occupancy),
    .i_sf_ready           (sf_ready),
    .i_qreqn              (i_qreqn),
    .o_qacceptn           (o_qacceptn),
    .o_qdeny              (o_qdeny),
    .o_qactive            (o_qactive),
    .o_quiesce            (quiesce),
    .i_rn_rx_link         (rn_rx_link),
    .i_sn_rx_link         (sn_rx_link),
    .i_rn_tx_link         (rn_tx_link),
    .i_sn_tx_link         (sn_tx_link),
    .i_busy_pocq          (pocq_busy),
    .i_busy_snp           (snp_busy),
    .i_busy_mem           (mem_busy),
    .i_busy_sf            (sf_busy),
    .i_busy_other         (admit_busy || dbuf_busy || !link_idle),
    .i_rn_rxlinkactivereq (i_rn_rxlinkactivereq),
    .i_sn_rxlinkactivereq (i_sn_rxlinkactivereq),
    .i_psel               (i_psel),
    .o_way_change         (way_change),
    .o_ways               (sf_ways),
    .o_way_busy           (way_busy),
    .o_disconnecting      (disconnecting),
    .o_qstate             (qstate),
    .o_sweep_busy         (pwr_sweep_busy)
  );

  // ---------------------------------------------------------------------------
  // Status and counter events
  // ---------------------------------------------------------------------------

  always_comb begin
    vb_used = '0;
    for (int v = 0; v < NUM_VB; v++) vb_used = vb_used + (VB_W + 1)'(vb_in_use[v]);
  end

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      evt_retry[n] = o_rn_txrsp_flitv[n] && (o_rn_txrsp_flit[n].opcode == RSP_RETRY_ACK);
    end
    for (int n = 0; n < NUM_RNF; n++) begin
      evt_snp[n] = o_rnf_txsnp_flitv[n] && (o_rnf_txsnp_flit[n].opcode != SNP_LCRD_RETURN);
    end
  end

  // Every SN-F response or data beat with an error raises the interrupt
  // cause, logged or not
  always_comb begin
    evt_sn_err = 1'b0;
    for (int k = 0; k < NUM_SNF; k++) begin
      if ((i_sn_rxrsp_flitv[k] && (i_sn_rxrsp_flit[k].opcode != RSP_LCRD_RETURN) &&
           (i_sn_rxrsp_flit[k].resp_err != ERR_OK)) ||
          (i_sn_rxdat_flitv[k] && (i_sn_rxdat_flit[k].opcode != DAT_LCRD_RETURN) &&
           (i_sn_rxdat_flit[k].resp_err != ERR_OK))) begin
        evt_sn_err = 1'b1;
      end
    end
  end

  assign evt_way_change = way_change;

  always_comb begin
    status               = '0;
    status.trk_used      = (TRK_W + 1)'(NUM_TRK) - free_cnt;
    status.vb_used       = vb_used;
    status.dbuf_used     = dbuf_used;
    status.sf_occupancy  = sf_occupancy;
    status.sf_ways       = sf_ways;
    status.sf_way_busy   = way_busy;
    status.sf_ready      = sf_ready;
    status.sf_sweep_busy = !sf_ready || sf_sweep_busy || pwr_sweep_busy;
    status.rn_rx_link    = rn_rx_link;
    status.rn_tx_link    = rn_tx_link;
    status.sn_rx_link    = sn_rx_link;
    status.sn_tx_link    = sn_tx_link;
    status.syscoack      = o_rnf_syscoack;
    status.disconnecting = disconnecting;
    status.snp_pending   = snp_outstanding;
    status.macro_pwr     = macro_pwr;
    status.qstate        = qstate;
    status.damaged_used  = sf_damaged_used;
    status.damaged_bank  = sf_damaged_bank;
  end

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------

  kh_regs u_regs (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_psel           (i_psel),
    .i_penable        (i_penable),
    .i_pwrite         (i_pwrite),
    .i_paddr          (i_paddr),
    .i_pwdata         (i_pwdata),
    .i_pstrb          (i_pstrb),
    .i_pprot          (i_pprot),
    .o_prdata         (o_prdata),
    .o_pready         (o_pready),
    .o_pslverr        (o_pslverr),
    .o_cfg            (cfg),
    .i_status         (status),
    .i_err_valid      (err_valid),
    .i_err            (err),
    .i_evt_req        (alloc_valid),
    .i_evt_retry      (evt_retry),
    .i_evt_snp        (evt_snp),
    .i_evt_sf_ce      (sf_macro_ce),
    .i_evt_way_change (evt_way_change),
    .i_evt_sn_err     (evt_sn_err),
    .i_evt_cg_trk     (cg_en_trk),
    .i_evt_cg_buf     (cg_en_buf),
    .i_evt_cg_pipe    (cg_en_pipe),
    .o_irq            (o_irq),
    .o_cg_en          (regs_cg_en)
  );

  // ---------------------------------------------------------------------------
  // Atomic unit
  // ---------------------------------------------------------------------------

  kh_amo u_amo (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_req_valid    (amo_req_valid),
    .i_req          (amo_req),
    .o_req_ready    (amo_req_ready),
    .o_rd_valid     (amo_rd_valid),
    .o_rd           (amo_rd),
    .i_rd_ready     (amo_rd_ready),
    .i_rd_data_valid(amo_rd_data_valid),
    .i_rd_data      (amo_rd_data),
    .o_wr_valid     (amo_wr_valid),
    .o_wr           (amo_wr),
    .o_wr_data      (amo_wr_data),
    .i_wr_ready     (amo_wr_ready),
    .o_done_valid   (amo_done_valid),
    .o_done_ctx     (amo_done_ctx),
    .o_busy         (amo_busy),
    .o_cg_en        (amo_cg_en)
  );

  // ---------------------------------------------------------------------------
  // SF macro power controls
  // ---------------------------------------------------------------------------

  // Each control is a bit of the macro's power state register, so it comes
  // straight from a flop
  always_comb begin
    for (int m = 0; m < SF_MACROS; m++) begin
      o_sf_macro_retain[m] = macro_pwr[m][MACRO_PWR_RETAIN_BIT];
      o_sf_macro_off[m]    = macro_pwr[m][MACRO_PWR_OFF_BIT];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_flit_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> (o_rn_txrsp_flitv == '0 && o_rn_txdat_flitv == '0 &&
                  o_rnf_txsnp_flitv == '0 && o_sn_txreq_flitv == '0 &&
                  o_sn_txdat_flitv == '0));
  a_no_credit_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> (o_rn_rxreq_lcrdv == '0 && o_rn_rxrsp_lcrdv == '0 &&
                  o_rn_rxdat_lcrdv == '0 && o_sn_rxrsp_lcrdv == '0 &&
                  o_sn_rxdat_lcrdv == '0));
  a_admit_waits_for_sf : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !sf_ready |-> (alloc_valid == '0));

  // Lookup wait. Round robin puts at most NUM_TRK - 1 other lookups ahead of an
  // entry, behind a full bank queue. A bank takes at most four cycles per
  // lookup when it repairs a row, and a sweep step takes one slot in five.
  localparam int LKUP_WAIT_MAX = 5 * (NUM_TRK + kh_sf_pkg::SF_QUEUE_DEPTH);

  logic [$clog2(LKUP_WAIT_MAX+1)-1:0] lkup_wait_r [NUM_TRK];
  logic [NUM_TRK-1:0]                 lkup_taken;

  always_comb begin
    lkup_taken = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (sf_lkup_valid[b] && sf_lkup_ready[b]) begin
        lkup_taken[sf_lkup[b].ctx[TRK_W-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!i_rst_n || !trk_lkup_req[i] || lkup_taken[i]) lkup_wait_r[i] <= '0;
      else lkup_wait_r[i] <= lkup_wait_r[i] + 1'b1;
    end
  end

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_lkup_wait
    a_lkup_wait_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trk_lkup_req[i] |-> (int'(lkup_wait_r[i]) <= LKUP_WAIT_MAX));
  end
`endif

endmodule
