// =============================================================================
// kh_pocq.sv  Point-of-coherence tracker
// =============================================================================

module kh_pocq
  import kh_pkg::*;
  import kh_pocq_pkg::*;
#(
    parameter int VICTIM_COPIES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      [    1:0] i_alloc_valid,
    input  kh_alloc_t [    1:0] i_alloc,
    output logic      [TRK_W:0] o_free_cnt,
    output logic      [TRK_W:0] o_low_cnt,
    output logic      [TRK_W:0] o_closing_cnt,

    output logic          [SF_BANKS-1:0] o_sf_lkup_valid,
    output kh_sf_lkup_t   [SF_BANKS-1:0] o_sf_lkup,
    input  logic          [SF_BANKS-1:0] i_sf_lkup_ready,
    input  logic          [SF_BANKS-1:0] i_sf_res_valid,
    input  kh_sf_res_t    [SF_BANKS-1:0] i_sf_res,
    input  logic                         i_sf_victim_valid,
    input  kh_sf_victim_t                i_sf_victim,
    input  kh_line_t [VICTIM_COPIES-1:0] i_sf_victim_line_copy,
    output logic          [  NUM_VB-1:0] o_vb_busy,
    output logic          [  NUM_VB-1:0] o_vb_used,
    output logic                         o_vb_free_valid,
    output logic          [    VB_W-1:0] o_vb_free,

    output logic                      o_mem_rd_valid,
    output kh_mem_rd_t                o_mem_rd,
    input  logic                      i_mem_rd_ready,
    output logic                      o_mem_dec_valid,
    output kh_mem_dec_t               o_mem_dec,
    output logic                      o_mem_wr_valid,
    output kh_mem_wr_t                o_mem_wr,
    input  logic                      i_mem_wr_ready,
    input  logic        [NUM_SNF-1:0] i_mem_rd_evt_valid,
    input  kh_mem_evt_t [NUM_SNF-1:0] i_mem_rd_evt,
    input  logic        [NUM_SNF-1:0] i_mem_wr_evt_valid,
    input  kh_mem_evt_t [NUM_SNF-1:0] i_mem_wr_evt,

    output logic         o_snp_req_valid,
    output kh_snp_req_t  o_snp_req,
    input  logic         i_snp_req_ready,
    input  logic         i_snp_done_valid,
    input  kh_snp_done_t i_snp_done,
    input  logic         [NUM_RN-1:0] i_fwd_pop,
    output kh_rnf_vec_t  o_snp_pending,

    output logic          o_buf_alloc_valid,
    output kh_buf_alloc_t o_buf_alloc,
    input  logic          i_buf_alloc_gnt,
    input  logic          [NUM_RN-1:0] i_buf_crd_room,
    output logic          o_buf_free_valid,
    output kh_ctx_t       o_buf_free_ctx,
    output logic          o_buf_send_valid,
    output kh_buf_send_t  o_buf_send,
    input  logic          i_buf_send_ready,
    input  logic          [NUM_RN-1:0] i_buf_send_room,
    input  logic          [NUM_RN-1:0] i_amo_busy,
    input  logic          i_dat_evt_valid,
    input  kh_dat_evt_t   i_dat_evt,
    input  logic          i_sent_evt_valid,
    input  kh_sent_evt_t  i_sent_evt,

    output logic         [NUM_RN-1:0] o_rsp_valid,
    output kh_rsp_flit_t [NUM_RN-1:0] o_rsp_flit,
    input  logic         [NUM_RN-1:0] i_rsp_ready,
    input  logic         [NUM_RN-1:0] i_rsp_valid,
    input  kh_rsp_flit_t [NUM_RN-1:0] i_rsp_flit,

    output logic               o_amo_req_valid,
    output kh_amo_req_t        o_amo_req,
    input  logic               i_amo_req_ready,
    input  logic               i_amo_done_valid,
    input  kh_ctx_t            i_amo_done_ctx,
    output logic [NUM_TRK-1:0] o_amo_visible,

    output logic          o_excl_req_valid,
    output kh_excl_req_t  o_excl_req,
    output logic          o_excl_set,
    input  logic          i_excl_done_valid,
    input  kh_excl_done_t i_excl_done,
    input  logic          i_excl_any,

    output logic               o_busy,
    output logic               o_cg_en,
    output logic [NUM_CTX-1:0] o_entry_cg_en,
    output logic [NUM_TRK-1:0] o_entry_valid,
    output logic [NUM_TRK-1:0] o_lkup_req,

    output logic        o_err_valid,
    output kh_err_evt_t o_err
);

  localparam int REPLAY_TICK_W = 3;

  // ---------------------------------------------------------------------------
  // Clock gate of the shared logic
  // ---------------------------------------------------------------------------

  // The CAM, free list, ordering, arbiters, direct path and error arbiter
  // change only while a context is valid, an allocation or victim arrives, or
  // a stray CompAck or forwarded beat is seen. The enable is formed from
  // registers and the incoming valids alone.
  logic [NUM_CTX-1:0] ctx_valid;
  logic               vb_free_valid_r;
  logic               err_busy;
  logic               direct_busy;
  logic               issue_busy;
  logic               order_busy;
  logic               comp_ack_any;
  logic               gclk;

  always_comb begin
    comp_ack_any = 1'b0;
    for (int p = 0; p < NUM_RN; p++) begin
      comp_ack_any |= i_rsp_valid[p] && (i_rsp_flit[p].opcode == RSP_COMP_ACK);
    end
  end

  assign o_cg_en = (ctx_valid != '0) || (i_alloc_valid != '0) || i_sf_victim_valid ||
                   vb_free_valid_r || err_busy || direct_busy || issue_busy || order_busy ||
                   comp_ack_any || (i_fwd_pop != '0);

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------

  logic      [NUM_TRK-1:0] entry_alloc;
  logic      [NUM_TRK-1:0] entry_release;
  logic      [NUM_TRK-1:0] entry_valid;
  logic      [NUM_TRK-1:0] entry_high;
  logic      [NUM_TRK-1:0] entry_closing;
  logic      [NUM_TRK-1:0] entry_amo_far;
  logic      [NUM_TRK-1:0] entry_amo_held;
  kh_ctx_t   [        1:0] alloc_ctx;
  kh_line_t  [        1:0] alloc_line;
  kh_alloc_t [NUM_TRK-1:0] entry_alloc_data;
  logic      [NUM_TRK-1:0][RN_W-1:0] entry_alloc_port;

  assign alloc_line[0] = i_alloc[0].req.addr[PA_W-1:LINE_OFS_W];
  assign alloc_line[1] = i_alloc[1].req.addr[PA_W-1:LINE_OFS_W];

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) entry_alloc_port[i] = entry_alloc_data[i].port;
  end

  kh_pocq_free u_free (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cg_en      (o_cg_en),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc      (i_alloc),
      .i_release    (entry_release),
      .i_closing    (entry_closing),
      .i_high       (entry_high),
      .i_valid      (entry_valid),
      .o_alloc_ctx  (alloc_ctx),
      .o_alloc      (entry_alloc),
      .o_alloc_data (entry_alloc_data),
      .o_free_cnt   (o_free_cnt),
      .o_low_cnt    (o_low_cnt),
      .o_closing_cnt(o_closing_cnt)
  );

  // ---------------------------------------------------------------------------
  // Hazard CAM
  // ---------------------------------------------------------------------------

  logic     [ NUM_CTX-1:0] ctx_active;
  kh_line_t [ NUM_CTX-1:0] ctx_line;
  logic     [ NUM_CTX-1:0] ctx_release;
  logic     [  NUM_VB-1:0] victim_release;
  logic     [SF_BANKS-1:0] take_valid;
  kh_ctx_t  [SF_BANKS-1:0] take_owner;
  kh_ctx_t  [SF_BANKS-1:0] take_victim;
  kh_ctx_t                 victim_ctx;

  assign victim_ctx  = kh_ctx_t'(NUM_TRK) + kh_ctx_t'(i_sf_victim.vb);
  assign ctx_release = {victim_release, entry_release};

  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      take_valid[b]  = i_sf_res_valid[b] && i_sf_res[b].took_back && !i_sf_res[b].replay;
      take_owner[b]  = i_sf_res[b].ctx;
      take_victim[b] = kh_ctx_t'(NUM_TRK) + kh_ctx_t'(i_sf_res[b].took_back_vb);
    end
  end

  kh_pocq_cam #(
      .VICTIM_COPIES(VICTIM_COPIES)
  ) u_cam (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cg_en       (o_cg_en),
      .i_alloc_valid (i_alloc_valid),
      .i_alloc_ctx   (alloc_ctx),
      .i_alloc_line  (alloc_line),
      .i_victim_valid(i_sf_victim_valid),
      .i_victim_ctx  (victim_ctx),
      .i_victim_line (i_sf_victim.line),
      .i_victim_line_copy(i_sf_victim_line_copy),
      .i_take_valid  (take_valid),
      .i_take_owner  (take_owner),
      .i_take_victim (take_victim),
      .i_release     (ctx_release),
      .o_valid       (ctx_valid),
      .o_active      (ctx_active),
      .o_line        (ctx_line)
  );

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------

  logic        [NUM_TRK-1:0] res_hit;
  kh_sf_res_t                res_sel        [NUM_TRK];
  logic        [NUM_TRK-1:0] rd_evt_hit;
  kh_mem_evt_t               rd_evt_sel     [NUM_TRK];
  logic        [NUM_CTX-1:0] wr_evt_hit;
  kh_mem_evt_t               wr_evt_sel     [NUM_CTX];
  logic        [NUM_CTX-1:0] snp_done_hit;
  logic        [NUM_TRK-1:0] dat_evt_hit;
  logic        [NUM_TRK-1:0] amo_done_hit;
  logic        [NUM_TRK-1:0] excl_done_hit;
  logic        [NUM_CTX-1:0] sent_evt_hit;
  logic        [NUM_TRK-1:0] comp_ack_hit;
  logic        [NUM_TRK-1:0] entry_ack_wait;
  logic        [ NUM_RN-1:0] comp_ack_stray;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      res_hit[i]    = 1'b0;
      res_sel[i]    = i_sf_res[0];
      rd_evt_hit[i] = 1'b0;
      rd_evt_sel[i] = i_mem_rd_evt[0];
      for (int b = 0; b < SF_BANKS; b++) begin
        if (i_sf_res_valid[b] && i_sf_res[b].ctx == kh_ctx_t'(i)) begin
          res_hit[i] = 1'b1;
          res_sel[i] = i_sf_res[b];
        end
      end
      for (int s = 0; s < NUM_SNF; s++) begin
        if (i_mem_rd_evt_valid[s] && i_mem_rd_evt[s].ctx == kh_ctx_t'(i)) begin
          rd_evt_hit[i] = 1'b1;
          rd_evt_sel[i] = i_mem_rd_evt[s];
        end
      end
      dat_evt_hit[i]   = i_dat_evt_valid && i_dat_evt.ctx == kh_ctx_t'(i);
      amo_done_hit[i]  = i_amo_done_valid && i_amo_done_ctx == kh_ctx_t'(i);
      excl_done_hit[i] = i_excl_done_valid && i_excl_done.ctx == kh_ctx_t'(i);
    end

    for (int c = 0; c < NUM_CTX; c++) begin
      wr_evt_hit[c] = 1'b0;
      wr_evt_sel[c] = i_mem_wr_evt[0];
      for (int s = 0; s < NUM_SNF; s++) begin
        if (i_mem_wr_evt_valid[s] && i_mem_wr_evt[s].ctx == kh_ctx_t'(c)) begin
          wr_evt_hit[c] = 1'b1;
          wr_evt_sel[c] = i_mem_wr_evt[s];
        end
      end
      snp_done_hit[c] = i_snp_done_valid && i_snp_done.ctx == kh_ctx_t'(c);
      sent_evt_hit[c] = i_sent_evt_valid && i_sent_evt.ctx == kh_ctx_t'(c);
    end
  end

  // CompAck carries the DBID, which is the entry index
  always_comb begin
    comp_ack_hit   = '0;
    comp_ack_stray = '0;
    for (int p = 0; p < NUM_RN; p++) begin
      if (i_rsp_valid[p] && i_rsp_flit[p].opcode == RSP_COMP_ACK) begin
        comp_ack_stray[p] = 1'b1;
        for (int i = 0; i < NUM_TRK; i++) begin
          if (i_rsp_flit[p].txn_id == kh_txn_id_t'(i) && entry_ack_wait[i]) begin
            comp_ack_hit[i]   = 1'b1;
            comp_ack_stray[p] = 1'b0;
          end
        end
      end
    end
  end

  // Replayed lookups go again when a victim entry frees, or after a few
  // cycles in case the free was seen before the replay arrived. The wake is
  // registered for the entry gate enables. It loads on the same clock as the
  // tick and the victim free, so it equals their decode in every cycle.
  logic [      NUM_TRK-1:0] entry_replay_wait;
  logic [REPLAY_TICK_W-1:0] replay_tick_r;
  logic [REPLAY_TICK_W-1:0] replay_tick_nxt;
  logic                     replay_wake_r;
  logic                     victim_release_any;

  assign replay_tick_nxt = (entry_replay_wait != '0) ? replay_tick_r + 1'b1 : replay_tick_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      replay_tick_r <= '0;
      replay_wake_r <= 1'b0;
    end else begin
      replay_tick_r <= replay_tick_nxt;
      replay_wake_r <= victim_release_any || (replay_tick_nxt == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // Context requests
  // ---------------------------------------------------------------------------

  logic          [NUM_TRK-1:0]            lkup_req;
  kh_sf_lkup_t   [NUM_TRK-1:0]            lkup_pay;
  logic          [NUM_TRK-1:0]            lkup_gnt;
  logic          [NUM_TRK-1:0]            rd_req;
  kh_mem_rd_t    [NUM_TRK-1:0]            rd_pay;
  logic          [NUM_TRK-1:0]            rd_gnt;
  logic          [NUM_TRK-1:0]            dec_req;
  kh_mem_dec_t   [NUM_TRK-1:0]            dec_pay;
  logic          [NUM_TRK-1:0]            dec_gnt;
  logic          [NUM_TRK-1:0]            send_req;
  kh_buf_send_t  [NUM_TRK-1:0]            send_pay;
  logic          [NUM_TRK-1:0]            send_gnt;
  logic          [NUM_TRK-1:0]            rsp_req;
  logic          [NUM_TRK-1:0][ RN_W-1:0] rsp_port;
  kh_rsp_flit_t  [NUM_TRK-1:0]            rsp_pay;
  logic          [NUM_TRK-1:0]            rsp_gnt;

  logic          [NUM_CTX-1:0]            wr_req;
  kh_mem_wr_t    [NUM_CTX-1:0]            wr_pay;
  logic          [NUM_CTX-1:0]            wr_gnt;
  logic          [NUM_CTX-1:0]            snp_req;
  kh_snp_req_t   [NUM_CTX-1:0]            snp_pay;
  logic          [NUM_CTX-1:0]            snp_gnt;
  logic          [NUM_CTX-1:0]            buf_req;
  kh_buf_alloc_t [NUM_CTX-1:0]            buf_pay;
  logic          [NUM_CTX-1:0]            buf_gnt;
  logic          [NUM_CTX-1:0]            free_req;
  logic          [NUM_CTX-1:0]            free_gnt;
  logic          [NUM_CTX-1:0]            err_req;
  kh_err_evt_t   [NUM_CTX-1:0]            err_pay;
  logic          [NUM_CTX-1:0]            err_gnt;

  logic          [ NUM_VB-1:0]            victim_release_req;

  logic          [NUM_TRK-1:0]            amo_req;
  kh_amo_req_t   [NUM_TRK-1:0]            amo_pay;
  logic          [NUM_TRK-1:0]            amo_gnt;

  logic          [NUM_TRK-1:0]            excl_req;
  kh_excl_req_t  [NUM_TRK-1:0]            excl_pay;
  logic          [NUM_TRK-1:0]            excl_gnt;
  logic          [NUM_TRK-1:0]            excl_skip;

  logic          [NUM_TRK-1:0]            ord_pred_valid;
  logic          [NUM_TRK-1:0][TRK_W-1:0] ord_pred;
  logic          [NUM_TRK-1:0][TRK_W-1:0] entry_pred;
  logic          [NUM_TRK-1:0]            ord_wr_done;
  logic          [NUM_TRK-1:0]            ord_comp_done;
  logic          [NUM_TRK-1:0]            pred_wr_done;
  logic          [NUM_TRK-1:0]            pred_comp_done;
  logic          [NUM_TRK-1:0]            pred_release;

  logic          [NUM_CTX-1:0]            snp_pend;
  logic          [NUM_TRK-1:0]            entry_direct_ok;
  logic          [NUM_TRK-1:0]            entry_fwd_take;
  logic          [NUM_TRK-1:0]            entry_fwd_cancel;

  // ---------------------------------------------------------------------------
  // Tracker entries
  // ---------------------------------------------------------------------------

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_entry
    kh_pocq_entry #(
        .IDX(i)
    ) u_entry (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_alloc         (entry_alloc[i]),
        .i_alloc_data    (entry_alloc_data[i]),
        .i_active        (ctx_active[i]),
        .i_line          (ctx_line[i]),
        .o_valid         (entry_valid[i]),
        .o_high          (entry_high[i]),
        .o_ack_wait      (entry_ack_wait[i]),
        .o_replay_wait   (entry_replay_wait[i]),
        .o_release       (entry_release[i]),
        .o_closing       (entry_closing[i]),
        .o_amo_far       (entry_amo_far[i]),
        .o_amo_held      (entry_amo_held[i]),
        .o_lkup_req      (lkup_req[i]),
        .o_lkup          (lkup_pay[i]),
        .i_lkup_gnt      (lkup_gnt[i]),
        .i_res_valid     (res_hit[i]),
        .i_res           (res_sel[i]),
        .i_wake          (replay_wake_r),
        .o_rd_req        (rd_req[i]),
        .o_rd            (rd_pay[i]),
        .i_rd_gnt        (rd_gnt[i]),
        .o_dec_req       (dec_req[i]),
        .o_dec           (dec_pay[i]),
        .i_dec_gnt       (dec_gnt[i]),
        .o_wr_req        (wr_req[i]),
        .o_wr            (wr_pay[i]),
        .i_wr_gnt        (wr_gnt[i]),
        .i_rd_evt_valid  (rd_evt_hit[i]),
        .i_rd_evt        (rd_evt_sel[i]),
        .i_wr_evt_valid  (wr_evt_hit[i]),
        .i_wr_evt        (wr_evt_sel[i]),
        .o_snp_req       (snp_req[i]),
        .o_snp           (snp_pay[i]),
        .i_snp_gnt       (snp_gnt[i]),
        .o_snp_pend      (snp_pend[i]),
        .o_direct_ok     (entry_direct_ok[i]),
        .i_fwd_take      (entry_fwd_take[i]),
        .o_fwd_cancel    (entry_fwd_cancel[i]),
        .i_snp_done_valid(snp_done_hit[i]),
        .i_snp_done      (i_snp_done),
        .o_buf_req       (buf_req[i]),
        .o_buf           (buf_pay[i]),
        .i_buf_gnt       (buf_gnt[i]),
        .o_free_req      (free_req[i]),
        .i_free_gnt      (free_gnt[i]),
        .o_send_req      (send_req[i]),
        .o_send          (send_pay[i]),
        .i_send_gnt      (send_gnt[i]),
        .i_dat_evt_valid (dat_evt_hit[i]),
        .i_dat_evt       (i_dat_evt),
        .i_sent_evt_valid(sent_evt_hit[i]),
        .i_sent_evt      (i_sent_evt),
        .o_rsp_req       (rsp_req[i]),
        .o_rsp_port      (rsp_port[i]),
        .o_rsp           (rsp_pay[i]),
        .i_rsp_gnt       (rsp_gnt[i]),
        .i_comp_ack      (comp_ack_hit[i]),
        .o_err_req       (err_req[i]),
        .o_err           (err_pay[i]),
        .i_err_gnt       (err_gnt[i]),
        .o_amo_req       (amo_req[i]),
        .o_amo           (amo_pay[i]),
        .i_amo_gnt       (amo_gnt[i]),
        .i_amo_done      (amo_done_hit[i]),
        .o_amo_visible   (o_amo_visible[i]),
        .o_excl_req      (excl_req[i]),
        .o_excl          (excl_pay[i]),
        .i_excl_gnt      (excl_gnt[i]),
        .i_excl_skip     (excl_skip[i]),
        .i_excl_done     (excl_done_hit[i]),
        .i_excl_pass     (i_excl_done.pass),
        .i_ord_pred_valid(ord_pred_valid[i]),
        .i_ord_pred      (ord_pred[i]),
        .o_ord_pred      (entry_pred[i]),
        .i_pred_wr_done  (pred_wr_done[i]),
        .i_pred_comp_done(pred_comp_done[i]),
        .i_pred_release  (pred_release[i]),
        .o_ord_wr_done   (ord_wr_done[i]),
        .o_ord_comp_done (ord_comp_done[i]),
        .o_cg_en         (o_entry_cg_en[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Ordered write streams
  // ---------------------------------------------------------------------------

  kh_pocq_order u_order (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_cg_en           (o_cg_en),
      .i_alloc_valid     (i_alloc_valid),
      .i_alloc           (i_alloc),
      .i_alloc_idx       (alloc_ctx[0][TRK_W-1:0]),
      .i_release         (entry_release),
      .i_entry_pred      (entry_pred),
      .i_wr_done         (ord_wr_done),
      .i_comp_done       (ord_comp_done),
      .o_alloc_pred_valid(ord_pred_valid),
      .o_alloc_pred      (ord_pred),
      .o_pred_wr_done    (pred_wr_done),
      .o_pred_comp_done  (pred_comp_done),
      .o_pred_release    (pred_release),
      .o_busy            (order_busy)
  );

  // ---------------------------------------------------------------------------
  // Victim contexts
  // ---------------------------------------------------------------------------

  logic [NUM_VB-1:0] victim_load;
  logic [NUM_VB-1:0] victim_remove;

  always_comb begin
    for (int v = 0; v < NUM_VB; v++) begin
      victim_load[v]   = i_sf_victim_valid && i_sf_victim.vb == VB_W'(v);
      victim_remove[v] = 1'b0;
      for (int b = 0; b < SF_BANKS; b++) begin
        if (take_valid[b] && i_sf_res[b].took_back_vb == VB_W'(v)) victim_remove[v] = 1'b1;
      end
    end
  end

  for (genvar v = 0; v < NUM_VB; v++) begin : g_victim
    localparam int C = NUM_TRK + v;

    kh_pocq_victim #(
        .VB(v)
    ) u_victim (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_load          (victim_load[v]),
        .i_victim        (i_sf_victim),
        .i_remove        (victim_remove[v]),
        .i_active        (ctx_active[C]),
        .i_line          (ctx_line[C]),
        .o_release_req   (victim_release_req[v]),
        .i_release_gnt   (victim_release[v]),
        .o_snp_req       (snp_req[C]),
        .o_snp           (snp_pay[C]),
        .o_snp_pend      (snp_pend[C]),
        .i_snp_gnt       (snp_gnt[C]),
        .i_snp_done_valid(snp_done_hit[C]),
        .i_snp_done      (i_snp_done),
        .o_buf_req       (buf_req[C]),
        .o_buf           (buf_pay[C]),
        .i_buf_gnt       (buf_gnt[C]),
        .o_free_req      (free_req[C]),
        .i_free_gnt      (free_gnt[C]),
        .o_wr_req        (wr_req[C]),
        .o_wr            (wr_pay[C]),
        .i_wr_gnt        (wr_gnt[C]),
        .i_wr_evt_valid  (wr_evt_hit[C]),
        .i_wr_evt        (wr_evt_sel[C]),
        .i_sent_evt_valid(sent_evt_hit[C]),
        .i_sent_evt      (i_sent_evt),
        .o_err_req       (err_req[C]),
        .o_err           (err_pay[C]),
        .i_err_gnt       (err_gnt[C]),
        .o_cg_en         (o_entry_cg_en[C])
    );

  end

  // ---------------------------------------------------------------------------
  // Victim release
  // ---------------------------------------------------------------------------

  // One victim frees per cycle, and the free is reported the cycle after the
  // line has been handed on
  logic [VB_W-1:0] victim_release_idx;
  logic [VB_W-1:0] vb_free_r;

  kh_pocq_arb #(
      .N   (NUM_VB),
      .HOLD(1'b0)
  ) u_victim_release_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (victim_release_req),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (victim_release_any),
      .o_gnt    (victim_release),
      .o_gnt_idx(victim_release_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      vb_free_valid_r <= 1'b0;
      vb_free_r       <= '0;
    end else begin
      vb_free_valid_r <= victim_release_any;
      vb_free_r       <= victim_release_idx;
    end
  end

  assign o_vb_free_valid = vb_free_valid_r;
  assign o_vb_free       = vb_free_r;

  // A victim stays busy until its free reaches the filter. Otherwise, in the
  // cycle between hand-over and free, a lookup of the line could take back
  // an entry whose holders were already invalidated. A victim that waits
  // behind a request of its line is not busy, because that request may take
  // it back, but its entry is in use.
  for (genvar v = 0; v < NUM_VB; v++) begin : g_vb_busy
    localparam int C = NUM_TRK + v;
    logic freeing;

    assign freeing      = vb_free_valid_r && (vb_free_r == VB_W'(v));
    assign o_vb_busy[v] = (ctx_valid[C] && ctx_active[C]) || freeing;
    assign o_vb_used[v] = ctx_valid[C] || freeing;
  end

  // ---------------------------------------------------------------------------
  // Request arbiters
  // ---------------------------------------------------------------------------

  kh_pocq_issue u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cg_en         (o_cg_en),
      .i_lkup_req      (lkup_req),
      .i_lkup_pay      (lkup_pay),
      .i_line          (ctx_line[NUM_TRK-1:0]),
      .o_lkup_gnt      (lkup_gnt),
      .o_sf_lkup_valid (o_sf_lkup_valid),
      .o_sf_lkup       (o_sf_lkup),
      .i_sf_lkup_ready (i_sf_lkup_ready),
      .i_rd_req        (rd_req),
      .i_rd_pay        (rd_pay),
      .o_rd_gnt        (rd_gnt),
      .o_mem_rd_valid  (o_mem_rd_valid),
      .o_mem_rd        (o_mem_rd),
      .i_mem_rd_ready  (i_mem_rd_ready),
      .i_dec_req       (dec_req),
      .i_dec_pay       (dec_pay),
      .o_dec_gnt       (dec_gnt),
      .o_mem_dec_valid (o_mem_dec_valid),
      .o_mem_dec       (o_mem_dec),
      .i_wr_req        (wr_req),
      .i_wr_pay        (wr_pay),
      .o_wr_gnt        (wr_gnt),
      .o_mem_wr_valid  (o_mem_wr_valid),
      .o_mem_wr        (o_mem_wr),
      .i_mem_wr_ready  (i_mem_wr_ready),
      .i_send_req      (send_req),
      .i_send_pay      (send_pay),
      .o_send_gnt      (send_gnt),
      .o_buf_send_valid(o_buf_send_valid),
      .o_buf_send      (o_buf_send),
      .i_buf_send_ready(i_buf_send_ready),
      .i_buf_send_room (i_buf_send_room),
      .i_dat_room      (i_buf_crd_room),
      .i_amo_busy      (i_amo_busy),
      .i_amo_req       (amo_req),
      .i_amo_pay       (amo_pay),
      .o_amo_gnt       (amo_gnt),
      .o_amo_req_valid (o_amo_req_valid),
      .o_amo_req       (o_amo_req),
      .i_amo_req_ready (i_amo_req_ready),
      .i_excl_req      (excl_req),
      .i_excl_pay      (excl_pay),
      .o_excl_gnt      (excl_gnt),
      .o_excl_skip     (excl_skip),
      .o_excl_req_valid(o_excl_req_valid),
      .o_excl_req      (o_excl_req),
      .o_excl_set      (o_excl_set),
      .i_excl_any      (i_excl_any),
      .i_rsp_req       (rsp_req),
      .i_rsp_port      (rsp_port),
      .i_rsp_pay       (rsp_pay),
      .o_rsp_gnt       (rsp_gnt),
      .o_rsp_valid     (o_rsp_valid),
      .o_rsp_flit      (o_rsp_flit),
      .i_rsp_ready     (i_rsp_ready),
      .o_busy          (issue_busy)
  );

  // ---------------------------------------------------------------------------
  // Direct snoops and line buffers
  // ---------------------------------------------------------------------------

  kh_pocq_direct u_direct (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cg_en          (o_cg_en),
      .i_sf_res_valid   (i_sf_res_valid),
      .i_sf_res         (i_sf_res),
      .i_direct_ok      (entry_direct_ok),
      .i_ctx_valid      (ctx_valid),
      .i_alloc_entry    (entry_alloc),
      .i_alloc_port     (entry_alloc_port),
      .i_release        (entry_release),
      .i_snp_req        (snp_req),
      .i_snp_pay        (snp_pay),
      .o_snp_gnt        (snp_gnt),
      .o_snp_req_valid  (o_snp_req_valid),
      .o_snp_req        (o_snp_req),
      .i_snp_req_ready  (i_snp_req_ready),
      .o_fwd_take       (entry_fwd_take),
      .i_fwd_cancel     (entry_fwd_cancel),
      .i_fwd_pop        (i_fwd_pop),
      .i_buf_req        (buf_req),
      .i_buf_pay        (buf_pay),
      .o_buf_gnt        (buf_gnt),
      .o_buf_alloc_valid(o_buf_alloc_valid),
      .o_buf_alloc      (o_buf_alloc),
      .i_buf_alloc_gnt  (i_buf_alloc_gnt),
      .i_buf_crd_room   (i_buf_crd_room),
      .i_amo_far        (entry_amo_far),
      .i_amo_held       (entry_amo_held),
      .i_free_req       (free_req),
      .o_free_gnt       (free_gnt),
      .o_buf_free_valid (o_buf_free_valid),
      .o_buf_free_ctx   (o_buf_free_ctx),
      .o_busy           (direct_busy)
  );

  // ---------------------------------------------------------------------------
  // Snoops still to be handed over
  // ---------------------------------------------------------------------------

  // Nodes that a lookup or a victim counted and whose snoop has not yet
  // reached kh_snp. A disconnecting node stays in DRAIN while any is left,
  // so every node a lookup counted is snooped and answered. A result is
  // counted by its whole presence vector in its own cycle, before its entry
  // holds the targets. A victim arrives with its result and is counted the
  // same way, because the node may enter DRAIN in that cycle.
  always_comb begin
    o_snp_pending = i_sf_victim_valid ? i_sf_victim.presence : '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      if (i_sf_res_valid[b] && !i_sf_res[b].replay) o_snp_pending |= i_sf_res[b].presence;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      if (snp_pend[c]) o_snp_pending |= snp_pay[c].targets;
    end
  end

  // ---------------------------------------------------------------------------
  // Error log
  // ---------------------------------------------------------------------------

  kh_pocq_err u_err (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cg_en         (o_cg_en),
      .i_comp_ack_stray(comp_ack_stray),
      .i_err_req       (err_req),
      .i_err_pay       (err_pay),
      .o_err_gnt       (err_gnt),
      .o_err_valid     (o_err_valid),
      .o_err           (o_err),
      .o_busy          (err_busy)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign o_busy        = (ctx_valid != '0) || vb_free_valid_r || err_busy || direct_busy;
  assign o_entry_valid = entry_valid;
  assign o_lkup_req    = lkup_req;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar b = 0; b < SF_BANKS; b++) begin : g_res_assert
    a_result_for_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sf_res_valid[b] |-> int'(i_sf_res[b].ctx) < NUM_TRK);
  end
  a_cg_hold_local :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((entry_replay_wait != '0) || victim_release_any || vb_free_valid_r ||
     (replay_wake_r != (victim_release_any || (replay_tick_nxt == '1)))) |-> o_cg_en)
  else $error("tracker replay and victim free registers change with their clock enable low");
  a_wake_matches_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    replay_wake_r == (vb_free_valid_r || (replay_tick_r == '1)));
  a_one_victim_per_cycle_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(victim_release));
`endif

endmodule
