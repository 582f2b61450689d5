// =============================================================================
// kh_fv_dbuf.sv  Formal harness of the line buffer allocation
// =============================================================================

module kh_fv_dbuf #(
    parameter string PROPERTY = "all"
) (
    input logic                  i_clk,
    input logic                  i_alloc_valid,
    input kh_pkg::kh_buf_alloc_t i_alloc,
    input logic                  i_free_valid,
    input kh_pkg::kh_ctx_t       i_free_ctx,
    input logic                  i_send_valid,
    input kh_pkg::kh_buf_send_t  i_send
);

  import kh_pkg::*;

  localparam int MAX_BUFS = 3;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------

  logic init_r = 1'b1;
  logic rst_n;

  always_ff @(posedge i_clk) init_r <= 1'b0;
  assign rst_n = !init_r;

  // ---------------------------------------------------------------------------
  // Design, with the data side idle
  // ---------------------------------------------------------------------------

  // Allocation and release never look at the data side, so it is held idle.
  // The credit proof also sends lines to the requesters, which needs no
  // write, because the levels and data are not looked at. The egress FIFOs
  // always have room, which only shortens the traces.
  localparam bit SENDS = (PROPERTY == "credits");

  logic send_valid;

  assign send_valid = SENDS && i_send_valid;

  logic                        dut_alloc_gnt;
  logic         [  NUM_RN-1:0] dut_dat_ready;
  logic         [ NUM_SNF-1:0] dut_mem_wr_ready;
  logic                        dut_dat_evt_valid;
  kh_dat_evt_t                 dut_dat_evt;
  logic                        dut_send_ready;
  logic         [  NUM_RN-1:0] dut_send_room;
  logic         [  NUM_RN-1:0] dut_crd_take;
  kh_crd_back_t                dut_crd_back;
  logic         [  NUM_RN-1:0] dut_rn_dat_valid;
  kh_dat_flit_t [  NUM_RN-1:0] dut_rn_dat_flit;
  logic         [ NUM_SNF-1:0] dut_sn_rd_ready;
  logic         [ NUM_SNF-1:0] dut_sn_dat_valid;
  kh_dat_flit_t [ NUM_SNF-1:0] dut_sn_dat_flit;
  logic                        dut_sent_evt_valid;
  kh_sent_evt_t                dut_sent_evt;
  logic                        dut_amo_rd_ready;
  logic                        dut_amo_rd_data_valid;
  kh_buf_beat_t                dut_amo_rd_data;
  logic                        dut_amo_wr_ready;
  logic                        dut_busy;
  logic         [    DBUF_W:0] dut_used;
  logic         [NUM_DBUF-1:0] dut_cg_en;
  logic                        dut_cg_en_shared;
  logic                        dut_err_valid;
  kh_err_evt_t                 dut_err;

  kh_dbuf u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_alloc_valid      (i_alloc_valid),
      .i_alloc            (i_alloc),
      .o_alloc_gnt        (dut_alloc_gnt),
      .i_free_valid       (i_free_valid),
      .i_free_ctx         (i_free_ctx),
      .o_crd_take         (dut_crd_take),
      .o_crd_back         (dut_crd_back),
      .i_dat_valid        ('0),
      .i_dat_flit         ('0),
      .o_dat_ready        (dut_dat_ready),
      .i_mem_wr_valid     ('0),
      .i_mem_wr_flit      ('0),
      .o_mem_wr_ready     (dut_mem_wr_ready),
      .o_dat_evt_valid    (dut_dat_evt_valid),
      .o_dat_evt          (dut_dat_evt),
      .i_send_valid       (send_valid),
      .i_send             (i_send),
      .o_send_ready       (dut_send_ready),
      .o_send_room        (dut_send_room),
      .o_rn_dat_valid     (dut_rn_dat_valid),
      .o_rn_dat_flit      (dut_rn_dat_flit),
      .i_rn_dat_count     ('0),
      .i_sn_rd_valid      ('0),
      .i_sn_rd            ('0),
      .o_sn_rd_ready      (dut_sn_rd_ready),
      .o_sn_dat_valid     (dut_sn_dat_valid),
      .o_sn_dat_flit      (dut_sn_dat_flit),
      .i_sn_dat_ready     ('0),
      .o_sent_evt_valid   (dut_sent_evt_valid),
      .o_sent_evt         (dut_sent_evt),
      .i_amo_rd_valid     ('0),
      .i_amo_rd           ('0),
      .o_amo_rd_ready     (dut_amo_rd_ready),
      .o_amo_rd_data_valid(dut_amo_rd_data_valid),
      .o_amo_rd_data      (dut_amo_rd_data),
      .i_amo_wr_valid     ('0),
      .i_amo_wr           ('0),
      .i_amo_wr_data      ('0),
      .o_amo_wr_ready     (dut_amo_wr_ready),
      .o_busy             (dut_busy),
      .o_used             (dut_used),
      .o_cg_en            (dut_cg_en),
      .o_cg_en_shared     (dut_cg_en_shared),
      .o_err_valid        (dut_err_valid),
      .o_err              (dut_err)
  );

  // ---------------------------------------------------------------------------
  // Buffers each context holds, as the tracker sees them
  // ---------------------------------------------------------------------------

  logic [ NUM_CTX-1:0][NUM_DBUF-1:0] held_r;
  logic [NUM_DBUF-1:0]               held_any;
  logic                              free_hit;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n) begin
        held_r[c] <= '0;
      end else if (dut_alloc_gnt && (int'(i_alloc.ctx) == c)) begin
        held_r[c] <= u_dut.alloc_mask;
      end else if (i_free_valid && (int'(i_free_ctx) == c)) begin
        held_r[c] <= '0;
      end
    end
  end

  always_comb begin
    held_any = '0;
    for (int c = 0; c < NUM_CTX; c++) held_any = held_any | held_r[c];
  end

  logic [NUM_DBUF-1:0] alloc_ctx_owns;

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      alloc_ctx_owns[b] = u_dut.used_r[b] && (u_dut.buf_ctx_r[b] == i_alloc.ctx);
    end
  end

  // A context asks again only once its buffers are freed, and never frees
  // and allocates in one cycle
  always_comb begin
    if (rst_n) begin
      if (i_alloc_valid) assume ((int'(i_alloc.ctx) < NUM_CTX) && (held_r[i_alloc.ctx] == '0));
      if (i_alloc_valid) assume (alloc_ctx_owns == '0);
      if (i_alloc_valid && i_free_valid) assume (i_alloc.ctx != i_free_ctx);
      if (i_free_valid) assume (int'(i_free_ctx) < NUM_CTX);
    end
  end

  // ---------------------------------------------------------------------------
  // Sends, as the tracker makes them
  // ---------------------------------------------------------------------------

  // A context granted with send sends its InitialData buffer to its own port
  // once, and frees its buffers only after that line's sent event. A refused
  // send is held. Three contexts take part, which is enough for a line in
  // flight beside the grant and free of another, and keeps the depth that
  // reaches the hand-back after a whole line within the time-out.
  logic [NUM_CTX-1:0]           may_send_r;
  logic [NUM_CTX-1:0]           in_flight_r;
  logic [NUM_CTX-1:0][RN_W-1:0] port_r;
  logic                         send_wait_r;
  kh_buf_send_t                 send_held_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!rst_n) begin
        may_send_r[c]  <= 1'b0;
        in_flight_r[c] <= 1'b0;
      end else begin
        if (dut_alloc_gnt && (int'(i_alloc.ctx) == c)) begin
          may_send_r[c] <= i_alloc.send;
          port_r[c]     <= i_alloc.port;
        end
        if (send_valid && dut_send_ready && (int'(i_send.ctx) == c)) begin
          may_send_r[c]  <= 1'b0;
          in_flight_r[c] <= 1'b1;
        end
        if (i_free_valid && (int'(i_free_ctx) == c)) may_send_r[c] <= 1'b0;
        if (dut_sent_evt_valid && (dut_sent_evt.dest == SENT_TO_RN) && (int'(dut_sent_evt.ctx) == c))
          in_flight_r[c] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    send_wait_r <= rst_n && send_valid && !dut_send_ready;
    send_held_r <= i_send;
  end

  always_comb begin
    if (rst_n) begin
      if (i_alloc_valid && i_alloc.send) assume (int'(i_alloc.port) < NUM_RN);
      if (SENDS && i_alloc_valid) assume (int'(i_alloc.ctx) < 3);
      if (send_valid) begin
        assume (int'(i_send.ctx) < NUM_CTX);
        assume (may_send_r[i_send.ctx] && (i_send.sel == BUF_SEL_INITIAL));
        assume (i_send.port == port_r[i_send.ctx]);
      end
      if (send_wait_r) assume (send_valid && (i_send == send_held_r));
      if (i_free_valid) assume (!in_flight_r[i_free_ctx]);
      if (i_free_valid && send_valid) assume (i_send.ctx != i_free_ctx);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // A grant takes exactly the buffers asked for, all of them free
  if (PROPERTY == "all" || PROPERTY == "alloc_unique") begin : g_alloc_unique
    always_ff @(posedge i_clk) begin
      if (rst_n && dut_alloc_gnt) begin
        assert ((u_dut.alloc_mask & u_dut.used_r) == '0);
        assert ($countones(u_dut.alloc_mask) == int'(i_alloc.count));
      end
    end
  end

  // Every buffer in use belongs to exactly one context, and a release frees
  // exactly the buffers of its context. The owner held with each buffer names
  // exactly its context's buffers, one of each place, which makes the property
  // inductive.
  if (PROPERTY == "all" || PROPERTY == "none_lost") begin : g_none_lost
    logic shared;
    logic bad_map;
    always_comb begin
      bad_map = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [NUM_DBUF-1:0] mapped;
        for (int b = 0; b < NUM_DBUF; b++) begin
          mapped[b] = u_dut.used_r[b] && (u_dut.buf_ctx_r[b] == kh_ctx_t'(c));
        end
        if (mapped != held_r[c]) bad_map = 1'b1;
      end
      for (int b = 0; b < NUM_DBUF; b++) begin
        for (int o = b + 1; o < NUM_DBUF; o++) begin
          if (u_dut.used_r[b] && u_dut.used_r[o] && (u_dut.buf_ctx_r[b] == u_dut.buf_ctx_r[o])
              && (u_dut.buf_sel_r[b] == u_dut.buf_sel_r[o]))
            bad_map = 1'b1;
        end
      end
    end
    always_comb begin
      shared = 1'b0;
      for (int c = 0; c < NUM_CTX; c++) begin
        for (int d = c + 1; d < NUM_CTX; d++) begin
          if ((held_r[c] & held_r[d]) != '0) shared = 1'b1;
        end
      end
    end
    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (u_dut.used_r == held_any);
        assert (!shared);
        assert (!bad_map);
        if (i_free_valid) assert (u_dut.free_mask == held_r[i_free_ctx]);
      end
    end
  end

  // Each granted send allocation takes BEATS credits of its port in the next
  // cycle, every beat sent to a requester pays one of its context's credits,
  // and a free hands back what is left, on the context's port, two cycles
  // later. The owed count of each context is kept here from the ports alone.
  if (PROPERTY == "credits") begin : g_credits
    logic [NUM_CTX-1:0][CRD_BACK_W-1:0] owed_r;
    logic [NUM_CTX-1:0][CRD_BACK_W-1:0] owed;
    logic [ NUM_RN-1:0]                 take_exp_r;
    kh_crd_back_t                       back_exp;
    kh_crd_back_t                       back_exp_r;
    kh_crd_back_t                       back_exp_rr;
    logic                               push_bad;

    always_comb begin
      owed     = owed_r;
      push_bad = 1'b0;
      for (int n = 0; n < NUM_RN; n++) begin
        if (dut_rn_dat_valid[n]) begin
          kh_txn_id_t c;
          c = dut_rn_dat_flit[n].dbid;
          if ((int'(c) >= NUM_CTX) || (owed[c] == '0) || (int'(port_r[c]) != n)) begin
            push_bad = 1'b1;
          end else begin
            owed[c] = owed[c] - CRD_BACK_W'(1);
          end
        end
      end
      back_exp = '0;
      if (i_free_valid) begin
        back_exp[port_r[i_free_ctx]] = owed[i_free_ctx];
        owed[i_free_ctx] = '0;
      end
      if (dut_alloc_gnt) owed[i_alloc.ctx] = i_alloc.send ? CRD_BACK_W'(BEATS) : '0;
    end

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        owed_r      <= '0;
        take_exp_r  <= '0;
        back_exp_r  <= '0;
        back_exp_rr <= '0;
      end else begin
        owed_r      <= owed;
        take_exp_r  <= (dut_alloc_gnt && i_alloc.send) ? NUM_RN'(1) << i_alloc.port : '0;
        back_exp_r  <= back_exp;
        back_exp_rr <= back_exp_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        assert (!push_bad);
        assert (dut_crd_take == take_exp_r);
        assert (dut_crd_back == back_exp_rr);
      end
    end
  end

endmodule
