// =============================================================================
// kh_fv_pocq_entry.sv  Formal harness of a tracker entry's clock gate
// =============================================================================

module kh_fv_pocq_entry #(
    parameter string PROPERTY = "all"
) (
    input logic                                     i_clk,
    input logic                                     i_alloc,
    input kh_pkg::kh_alloc_t                        i_alloc_data,
    input logic                                     i_active,
    input kh_pkg::kh_line_t                         i_line,
    input logic                                     i_lkup_gnt,
    input logic                                     i_res_valid,
    input kh_pkg::kh_sf_res_t                       i_res,
    input logic                                     i_wake,
    input logic                                     i_rd_gnt,
    input logic                                     i_dec_gnt,
    input logic                                     i_wr_gnt,
    input logic                                     i_rd_evt_valid,
    input kh_pkg::kh_mem_evt_t                      i_rd_evt,
    input logic                                     i_wr_evt_valid,
    input kh_pkg::kh_mem_evt_t                      i_wr_evt,
    input logic                                     i_snp_gnt,
    input logic                                     i_fwd_take,
    input logic                                     i_snp_done_valid,
    input kh_pkg::kh_snp_done_t                     i_snp_done,
    input logic                                     i_buf_gnt,
    input logic                                     i_free_gnt,
    input logic                                     i_send_gnt,
    input logic                                     i_dat_evt_valid,
    input kh_pkg::kh_dat_evt_t                      i_dat_evt,
    input logic                                     i_sent_evt_valid,
    input kh_pkg::kh_sent_evt_t                     i_sent_evt,
    input logic                                     i_rsp_gnt,
    input logic                                     i_comp_ack,
    input logic                                     i_err_gnt,
    input logic                                     i_amo_gnt,
    input logic                                     i_amo_done,
    input logic                                     i_excl_gnt,
    input logic                                     i_excl_skip,
    input logic                                     i_excl_done,
    input logic                                     i_excl_pass,
    input logic                                     i_ord_pred_valid,
    input logic                 [kh_pkg::TRK_W-1:0] i_ord_pred,
    input logic                                     i_pred_wr_done,
    input logic                                     i_pred_comp_done,
    input logic                                     i_pred_release
);

  import kh_pkg::*;
  import kh_pocq_pkg::*;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic init_r = 1'b1;
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    init_q <= init_r;
  end
  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // Design, every register on the free clock
  // ---------------------------------------------------------------------------

  logic                      dut_valid;
  logic                      dut_high;
  logic                      dut_ack_wait;
  logic                      dut_replay_wait;
  logic                      dut_release;
  logic                      dut_closing;
  logic                      dut_lkup_req;
  kh_sf_lkup_t               dut_lkup;
  logic                      dut_rd_req;
  kh_mem_rd_t                dut_rd;
  logic                      dut_dec_req;
  kh_mem_dec_t               dut_dec;
  logic                      dut_wr_req;
  kh_mem_wr_t                dut_wr;
  logic                      dut_snp_req;
  kh_snp_req_t               dut_snp;
  logic                      dut_snp_pend;
  logic                      dut_direct_ok;
  logic                      dut_fwd_cancel;
  logic                      dut_buf_req;
  kh_buf_alloc_t             dut_buf;
  logic                      dut_free_req;
  logic                      dut_send_req;
  kh_buf_send_t              dut_send;
  logic                      dut_rsp_req;
  logic          [ RN_W-1:0] dut_rsp_port;
  kh_rsp_flit_t              dut_rsp;
  logic                      dut_err_req;
  kh_err_evt_t               dut_err;
  logic                      dut_amo_req;
  kh_amo_req_t               dut_amo;
  logic                      dut_amo_visible;
  logic                      dut_excl_req;
  kh_excl_req_t              dut_excl;
  logic          [TRK_W-1:0] dut_ord_pred;
  logic                      dut_ord_wr_done;
  logic                      dut_ord_comp_done;
  logic                      dut_cg_en;

  kh_pocq_entry u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_alloc         (i_alloc),
      .i_alloc_data    (i_alloc_data),
      .i_active        (i_active),
      .i_line          (i_line),
      .o_valid         (dut_valid),
      .o_high          (dut_high),
      .o_ack_wait      (dut_ack_wait),
      .o_replay_wait   (dut_replay_wait),
      .o_release       (dut_release),
      .o_closing       (dut_closing),
      .o_lkup_req      (dut_lkup_req),
      .o_lkup          (dut_lkup),
      .i_lkup_gnt      (i_lkup_gnt),
      .i_res_valid     (i_res_valid),
      .i_res           (i_res),
      .i_wake          (i_wake),
      .o_rd_req        (dut_rd_req),
      .o_rd            (dut_rd),
      .i_rd_gnt        (i_rd_gnt),
      .o_dec_req       (dut_dec_req),
      .o_dec           (dut_dec),
      .i_dec_gnt       (i_dec_gnt),
      .o_wr_req        (dut_wr_req),
      .o_wr            (dut_wr),
      .i_wr_gnt        (i_wr_gnt),
      .i_rd_evt_valid  (i_rd_evt_valid),
      .i_rd_evt        (i_rd_evt),
      .i_wr_evt_valid  (i_wr_evt_valid),
      .i_wr_evt        (i_wr_evt),
      .o_snp_req       (dut_snp_req),
      .o_snp           (dut_snp),
      .i_snp_gnt       (i_snp_gnt),
      .o_snp_pend      (dut_snp_pend),
      .o_direct_ok     (dut_direct_ok),
      .i_fwd_take      (i_fwd_take),
      .o_fwd_cancel    (dut_fwd_cancel),
      .i_snp_done_valid(i_snp_done_valid),
      .i_snp_done      (i_snp_done),
      .o_buf_req       (dut_buf_req),
      .o_buf           (dut_buf),
      .i_buf_gnt       (i_buf_gnt),
      .o_free_req      (dut_free_req),
      .i_free_gnt      (i_free_gnt),
      .o_send_req      (dut_send_req),
      .o_send          (dut_send),
      .i_send_gnt      (i_send_gnt),
      .i_dat_evt_valid (i_dat_evt_valid),
      .i_dat_evt       (i_dat_evt),
      .i_sent_evt_valid(i_sent_evt_valid),
      .i_sent_evt      (i_sent_evt),
      .o_rsp_req       (dut_rsp_req),
      .o_rsp_port      (dut_rsp_port),
      .o_rsp           (dut_rsp),
      .i_rsp_gnt       (i_rsp_gnt),
      .i_comp_ack      (i_comp_ack),
      .o_err_req       (dut_err_req),
      .o_err           (dut_err),
      .i_err_gnt       (i_err_gnt),
      .o_amo_req       (dut_amo_req),
      .o_amo           (dut_amo),
      .i_amo_gnt       (i_amo_gnt),
      .i_amo_done      (i_amo_done),
      .o_amo_visible   (dut_amo_visible),
      .o_excl_req      (dut_excl_req),
      .o_excl          (dut_excl),
      .i_excl_gnt      (i_excl_gnt),
      .i_excl_skip     (i_excl_skip),
      .i_excl_done     (i_excl_done),
      .i_excl_pass     (i_excl_pass),
      .i_ord_pred_valid(i_ord_pred_valid),
      .i_ord_pred      (i_ord_pred),
      .o_ord_pred      (dut_ord_pred),
      .i_pred_wr_done  (i_pred_wr_done),
      .i_pred_comp_done(i_pred_comp_done),
      .i_pred_release  (i_pred_release),
      .o_ord_wr_done   (dut_ord_wr_done),
      .o_ord_comp_done (dut_ord_comp_done),
      .o_cg_en         (dut_cg_en)
  );

  // ---------------------------------------------------------------------------
  // Grants with their request terms
  // ---------------------------------------------------------------------------

  // The enable leaves the grants out, so each grant and awaited answer comes
  // only with the term that stands in for it, as the tracker's arbiters keep
  // it (a_cg_gnt_open)
  always_comb begin
    if (rst_n) begin
      if (i_lkup_gnt) assume (dut_lkup_req);
      if (i_rd_gnt) assume (dut_rd_req);
      if (i_dec_gnt) assume (dut_dec_req);
      if (i_wr_gnt) assume (u_dut.wr_ask);
      if (i_buf_gnt) assume (dut_buf_req);
      if (i_free_gnt) assume (dut_free_req);
      if (i_send_gnt) assume (dut_send_req);
      if (i_rsp_gnt) assume (u_dut.rsp_ask);
      if (i_err_gnt) assume (dut_err_req);
      if (i_amo_gnt) assume (dut_amo_req);
      if (i_excl_gnt || i_excl_skip) assume (dut_excl_req);
      if (i_snp_gnt || i_fwd_take) assume (dut_snp_pend);
      if (i_amo_done) assume (u_dut.st_r.amo_wait);
      if (i_excl_done) assume (u_dut.st_r.excl_wait);
    end
  end

  // ---------------------------------------------------------------------------
  // Gated state one cycle back
  // ---------------------------------------------------------------------------

  logic           cg_en_q;
  kh_pocq_entry_t st_q;

  always_ff @(posedge i_clk) begin
    cg_en_q <= dut_cg_en;
    st_q    <= u_dut.st_r;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // No gated register changes across an edge with the enable low
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q && !cg_en_q) assert (u_dut.st_r == st_q);
    end
  end

endmodule
