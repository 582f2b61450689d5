// =============================================================================
// kh_fv_pocq_direct.sv  Formal harness of the tracker's buffer allocation
// =============================================================================

module kh_fv_pocq_direct #(
    parameter string PROPERTY = "all"
) (
    input logic                                          i_clk,
    input logic                                          i_cg_en,
    input logic                [kh_pkg::SF_BANKS-1:0]    i_sf_res_valid,
    input kh_pkg::kh_sf_res_t  [kh_pkg::SF_BANKS-1:0]    i_sf_res,
    input logic                [ kh_pkg::NUM_TRK-1:0]    i_direct_ok,
    input logic                [ kh_pkg::NUM_TRK-1:0]    i_alloc_entry,
    input logic                [ kh_pkg::NUM_TRK-1:0][kh_pkg::RN_W-1:0] i_alloc_port,
    input logic                [ kh_pkg::NUM_TRK-1:0]    i_alloc_atomic,
    input logic                [ kh_pkg::NUM_TRK-1:0]    i_alloc_reserve,
    input logic                [ kh_pkg::NUM_TRK-1:0]    i_alloc_send,
    input logic                [ kh_pkg::NUM_TRK-1:0]    i_alloc_amo_far,
    input logic                [  kh_pkg::NUM_VB-1:0]    i_victim_load,
    input logic                [ kh_pkg::NUM_CTX-1:0]    i_release,
    input logic                [ kh_pkg::NUM_CTX-1:0]    i_buf_ask,
    input logic                [ kh_pkg::NUM_CTX-1:0]    i_snp_ask,
    input kh_pkg::kh_snp_req_t [ kh_pkg::NUM_CTX-1:0]    i_snp_pay,
    input logic                [ kh_pkg::NUM_CTX-1:0]    i_free_ask,
    input logic                                          i_snp_req_ready,
    input logic                [ kh_pkg::NUM_TRK-1:0]    i_fwd_cancel,
    input logic                [  kh_pkg::NUM_RN-1:0]    i_fwd_pop,
    input logic                [  kh_pkg::NUM_RN-1:0]    i_buf_crd_room
);

  import kh_pkg::*;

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
  // Contexts
  // ---------------------------------------------------------------------------

  // Each context holds its allocation request for its life. A buffer request
  // is kept until its grant, the buffers until their free, and a snoop
  // request until its grant. A direct decision sets its context's snoop
  // request, as the lookup result does in the entry. A context releases with
  // none of them left.
  logic          [NUM_CTX-1:0] valid_r;
  kh_buf_alloc_t [NUM_CTX-1:0] pay_r;
  logic          [NUM_CTX-1:0] breq_r;
  logic          [NUM_CTX-1:0] held_r;
  logic          [NUM_CTX-1:0] sreq_r;
  logic          [NUM_CTX-1:0] load;
  kh_buf_alloc_t [NUM_CTX-1:0] load_pay;
  logic          [NUM_CTX-1:0] buf_gnt;
  logic          [NUM_CTX-1:0] snp_gnt;
  logic          [NUM_CTX-1:0] free_gnt;
  logic          [NUM_CTX-1:0] direct_snp;
  logic          [NUM_TRK-1:0] amo_far_r;
  logic          [NUM_TRK-1:0] amo_got_r;
  logic          [NUM_TRK-1:0] amo_far;
  logic          [NUM_TRK-1:0] amo_held;

  assign direct_snp = u_dut.decide_snp ? u_dut.direct_onehot : '0;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      load_pay[c]     = '0;
      load_pay[c].ctx = kh_ctx_t'(c);
      if (c < NUM_TRK) begin
        load[c]                 = i_alloc_entry[c];
        load_pay[c].count       = i_alloc_atomic[c] ? 2'd3 : 2'd1;
        load_pay[c].use_reserve = i_alloc_reserve[c];
        load_pay[c].send        = i_alloc_send[c];
        load_pay[c].port        = i_alloc_port[c];
      end else begin
        load[c]                 = i_victim_load[c - NUM_TRK];
        load_pay[c].count       = 2'd1;
        load_pay[c].use_reserve = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      valid_r <= '0;
      breq_r  <= '0;
      held_r  <= '0;
      sreq_r  <= '0;
    end else begin
      valid_r <= (valid_r | load) & ~i_release;
      breq_r  <= (breq_r | i_buf_ask) & ~buf_gnt;
      held_r  <= (held_r | buf_gnt) & ~free_gnt;
      sreq_r  <= (sreq_r | i_snp_ask | direct_snp) & ~snp_gnt;
    end
    for (int c = 0; c < NUM_CTX; c++) if (load[c]) pay_r[c] <= load_pay[c];
  end

  // A far atomic that returns data is past its buffer grant from the grant
  // until its release, as the entry reports it
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      amo_got_r <= '0;
    end else begin
      amo_got_r <= (amo_got_r | buf_gnt[NUM_TRK-1:0]) & ~i_release[NUM_TRK-1:0] &
                   ~i_alloc_entry;
    end
    for (int c = 0; c < NUM_TRK; c++) if (i_alloc_entry[c]) amo_far_r[c] <= i_alloc_amo_far[c];
  end

  assign amo_far  = valid_r[NUM_TRK-1:0] & amo_far_r;
  assign amo_held = amo_far & amo_got_r;

  // Requests and results come from valid contexts only, as the entries and
  // the snoop filter give them
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (load[c]) assume (!valid_r[c]);
        if (c < NUM_TRK && load[c] && i_alloc_amo_far[c]) begin
          assume (!load_pay[c].use_reserve && !load_pay[c].send && load_pay[c].count == 2'd3);
        end
        if (load[c] && load_pay[c].use_reserve) begin
          assume (!load_pay[c].send && load_pay[c].count == 2'd1);
        end
        if (i_release[c]) assume (valid_r[c] && !breq_r[c] && !held_r[c] && !sreq_r[c]);
        // A context whose buffer the direct path binds waits for its snoop
        if (i_release[c]) begin
          assume (!((u_dut.decide_buf || u_dut.decide_snp) && u_dut.direct_onehot[c]));
          assume (!(u_dut.dbuf_valid_r && u_dut.direct_onehot_r[c]));
        end
        if (i_buf_ask[c]) begin
          assume (valid_r[c] && !i_release[c] && !breq_r[c] && !held_r[c] && !buf_gnt[c]);
        end
        if (i_snp_ask[c]) assume (valid_r[c] && !i_release[c] && !sreq_r[c]);
      end
      // Only single-buffer flows bind a buffer on the direct path
      for (int c = 0; c < NUM_TRK; c++) begin
        if (i_direct_ok[c]) begin
          assume (valid_r[c] && !breq_r[c] && !held_r[c] && !buf_gnt[c] && !sreq_r[c]);
          assume (pay_r[c].count == 2'd1 && !pay_r[c].use_reserve);
        end
        if (i_fwd_cancel[c]) assume (valid_r[c]);
      end
      for (int b = 0; b < SF_BANKS; b++) begin
        if (i_sf_res_valid[b]) begin
          assume (int'(i_sf_res[b].ctx) < NUM_TRK);
          assume (valid_r[i_sf_res[b].ctx]);
          assume (i_sf_res[b].carry.fwd_port == pay_r[i_sf_res[b].ctx].port);
        end
      end
    end
  end

  // The shared enable is low only with no context valid, nothing arriving
  // and the direct path idle, as kh_pocq forms it
  logic busy;

  always_comb begin
    if (rst_n && !i_cg_en) begin
      assume (valid_r == '0);
      assume (i_alloc_entry == '0 && i_victim_load == '0);
      assume (i_fwd_pop == '0);
      assume (!busy);
    end
  end

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------

  // All or nothing, four kept for the reserve users. A free returns the
  // buffers at the next edge, as kh_dbuf's map does.
  logic                     alloc_valid;
  kh_buf_alloc_t            alloc;
  logic                     alloc_gnt;
  logic                     free_valid;
  kh_ctx_t                  free_ctx;
  logic        [DBUF_W:0]   used_r;
  logic        [DBUF_W+1:0] room;

  assign room      = (DBUF_W + 2)'(NUM_DBUF) - (DBUF_W + 2)'(used_r);
  assign alloc_gnt = alloc_valid && (alloc.count != '0) &&
                     (room >= (DBUF_W + 2)'(alloc.count) +
                              (alloc.use_reserve ? '0 : (DBUF_W + 2)'(DBUF_RESERVE)));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      used_r <= '0;
    end else begin
      used_r <= used_r + (alloc_gnt ? (DBUF_W + 1)'(alloc.count) : '0) -
                (free_valid ? (DBUF_W + 1)'(pay_r[free_ctx].count) : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic               snp_req_valid;
  kh_snp_req_t        snp_req;
  logic [NUM_TRK-1:0] fwd_take;
  logic [NUM_TRK-1:0][RN_W-1:0] alloc_port;

  always_comb begin
    for (int c = 0; c < NUM_TRK; c++) alloc_port[c] = i_alloc_port[c];
  end

  kh_pocq_direct u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_cg_en          (i_cg_en),
      .i_sf_res_valid   (i_sf_res_valid),
      .i_sf_res         (i_sf_res),
      .i_direct_ok      (i_direct_ok),
      .i_ctx_valid      (valid_r),
      .i_alloc_entry    (i_alloc_entry),
      .i_alloc_port     (alloc_port),
      .i_release        (i_release[NUM_TRK-1:0]),
      .i_snp_req        (sreq_r),
      .i_snp_pay        (i_snp_pay),
      .o_snp_gnt        (snp_gnt),
      .o_snp_req_valid  (snp_req_valid),
      .o_snp_req        (snp_req),
      .i_snp_req_ready  (i_snp_req_ready),
      .o_fwd_take       (fwd_take),
      .i_fwd_cancel     (i_fwd_cancel),
      .i_fwd_pop        (i_fwd_pop),
      .i_buf_req        (breq_r),
      .i_buf_pay        (pay_r),
      .o_buf_gnt        (buf_gnt),
      .o_buf_alloc_valid(alloc_valid),
      .o_buf_alloc      (alloc),
      .i_buf_alloc_gnt  (alloc_gnt),
      .i_buf_crd_room   (i_buf_crd_room),
      .i_amo_far        (amo_far),
      .i_amo_held       (amo_held),
      .i_free_req       (held_r & i_free_ask),
      .o_free_gnt       (free_gnt),
      .o_buf_free_valid (free_valid),
      .o_buf_free_ctx   (free_ctx),
      .o_busy           (busy)
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // The tracker's count of buffers in use is the line buffers' own, the
  // direct allocation is always granted, and a waiter is one valid entry
  // that still asks. Each property below is proved together with these,
  // which make it inductive.
  logic [DBUF_W+1:0] held_count;
  logic [DBUF_W+1:0] resv_count;
  logic [ TRK_W-1:0] wait_idx;

  always_comb begin
    wait_idx = '0;
    for (int c = 0; c < NUM_TRK; c++) if (u_dut.wait_ctx_r[c]) wait_idx = TRK_W'(c);
  end

  always_comb begin
    held_count = '0;
    resv_count = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (held_r[c]) held_count = held_count + (DBUF_W + 2)'(pay_r[c].count);
      if (held_r[c] && pay_r[c].use_reserve) resv_count = resv_count + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rst_n) begin
      assert (held_count == (DBUF_W + 2)'(used_r));
      assert (int'(used_r) <= NUM_DBUF);
      assert (resv_count == (DBUF_W + 2)'(u_dut.resv_now));
      assert (u_dut.resv_room_copy_r == ((int'(u_dut.resv_used_r) < DBUF_RESERVE - 1) ? '1 : '0));
      for (int c = 0; c < NUM_CTX; c++) begin
        if (valid_r[c]) begin
          assert (pay_r[c].ctx == kh_ctx_t'(c));
          assert (pay_r[c].count inside {2'd1, 2'd3});
          if (pay_r[c].use_reserve) assert (!pay_r[c].send && pay_r[c].count == 2'd1);
          if (c >= NUM_TRK) assert (pay_r[c].use_reserve);
          if (c < NUM_TRK && amo_far_r[c]) begin
            assert (pay_r[c].count == 2'd3 && !pay_r[c].use_reserve && !pay_r[c].send);
          end
        end
      end
      assert (u_dut.buf_used_nxt == used_r);
      assert ((breq_r & held_r) == '0);
      if (u_dut.dbuf_valid_r) begin
        assert ($countones(u_dut.direct_onehot_r) == 1);
        assert ((u_dut.direct_onehot_r & valid_r & ~held_r) != '0);
        assert (pay_r[u_dut.dsnp_pay_r.ctx].count == 2'd1);
        assert (!pay_r[u_dut.dsnp_pay_r.ctx].use_reserve);
        assert (u_dut.direct_onehot_r[u_dut.dsnp_pay_r.ctx]);
        assert (int'(u_dut.dsnp_pay_r.ctx) < NUM_TRK);
      end
      assert (!u_dut.dbuf_valid_r || alloc_gnt);
      assert ((held_r & ~valid_r) == '0);
      assert ((amo_got_r & ~valid_r[NUM_TRK-1:0]) == '0);
      if (u_dut.dbuf_valid_r) assert ((u_dut.direct_onehot_r[NUM_TRK-1:0] & amo_far) == '0);
      assert ((breq_r & ~valid_r) == '0);
      if (u_dut.wait_any_r) begin
        assert ($countones(u_dut.wait_ctx_r) == 1);
        assert ((u_dut.wait_ctx_r & valid_r[NUM_TRK-1:0] & breq_r[NUM_TRK-1:0]) != '0);
        assert (!u_dut.dbuf_valid_r && !u_dut.decide_buf);
        assert (!pay_r[wait_idx].use_reserve);
        assert (pay_r[wait_idx].port == u_dut.wait_port_r);
        assert (pay_r[wait_idx].send == u_dut.wait_send_r);
      end
      assert ((sreq_r & ~valid_r) == '0);
      if (u_dut.u_snp_arb.hold_r) begin
        assert ($countones(u_dut.u_snp_arb.hold_gnt_r) == 1);
        assert ((sreq_r & u_dut.u_snp_arb.hold_gnt_r) != '0);
      end
      if (u_dut.dsnp_valid_r) begin
        assert ($countones(u_dut.direct_onehot_r) == 1);
        assert ((sreq_r & u_dut.direct_onehot_r) != '0);
      end
    end
  end

  // First waiter: while it is set, every offer without the reserve is its
  // own, the direct path binds nothing, and it keeps its port and send flag.
  // A refusal of an allocation without the reserve sets it when it is clear.
  if (PROPERTY == "all" || PROPERTY == "waiter") begin : g_waiter
    logic wait_q;
    logic refused_q;

    always_ff @(posedge i_clk) begin
      wait_q    <= u_dut.wait_any_r;
      refused_q <= alloc_valid && !alloc_gnt && !alloc.use_reserve;
    end

    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        if (u_dut.wait_any_r) begin
          if (alloc_valid && !alloc.use_reserve) begin
            assert ((u_dut.buf_arb_gnt[NUM_TRK-1:0] & u_dut.wait_ctx_r) != '0);
          end
        end
        if (!init_q && refused_q && !wait_q) assert (u_dut.wait_any_r);
      end
    end
  end

  // Far atomics returning data: no two of one port are past their buffer
  // grant, and the first waiter is never held back by one. The per-port
  // registers follow the entries' flags and the grants of the cycle before.
  if (PROPERTY == "all" || PROPERTY == "amo") begin : g_amo
    logic [2**RN_W-1:0] held_port_q;
    logic [2**RN_W-1:0] gnt_port_q;
    logic [2**RN_W-1:0] held_port;
    logic [2**RN_W-1:0] gnt_port;

    always_comb begin
      held_port = '0;
      gnt_port  = '0;
      for (int c = 0; c < NUM_TRK; c++) begin
        if (amo_held[c]) held_port[pay_r[c].port] = 1'b1;
        if (buf_gnt[c] && amo_far[c]) gnt_port[pay_r[c].port] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      held_port_q <= rst_n ? held_port : '0;
      gnt_port_q  <= rst_n ? gnt_port : '0;
    end

    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        for (int p = 0; p < 2 ** RN_W; p++) begin
          logic [NUM_TRK-1:0] one_port;
          for (int c = 0; c < NUM_TRK; c++) begin
            one_port[c] = amo_held[c] && (pay_r[c].port == RN_W'(p));
          end
          assert ($countones(one_port) <= 1);
        end
        if (!init_q) begin
          assert (u_dut.amo_held_r == held_port_q);
          assert (u_dut.amo_gnt_r == gnt_port_q);
        end
        assert ((gnt_port & (u_dut.amo_held_r | u_dut.amo_gnt_r)) == '0);
        if (u_dut.wait_any_r) begin
          assert ((u_dut.wait_ctx_r & amo_far & ~u_dut.ctx_amo_ok[NUM_TRK-1:0]) == '0);
        end
      end
    end
  end

  // Reserve users: while a waiter is set, a CopyBack or back-invalidation
  // write is granted a buffer only while such writes hold fewer than
  // DBUF_RESERVE, and their count never exceeds the buffers in use
  if (PROPERTY == "all" || PROPERTY == "reserve") begin : g_reserve
    logic resv_gnt;

    assign resv_gnt = alloc_valid && alloc_gnt && alloc.use_reserve;

    always_ff @(posedge i_clk) begin
      if (rst_n) begin
        if (u_dut.wait_any_r && resv_gnt) assert (int'(resv_count) < DBUF_RESERVE);
        assert (resv_count <= (DBUF_W + 2)'(used_r));
      end
    end
  end

  // Credit room: a send allocation follows a cycle in which its port had room
  // and was offered no send allocation
  if (PROPERTY == "all" || PROPERTY == "credit") begin : g_credit
    logic [NUM_RN-1:0] room_q;
    logic [NUM_RN-1:0] sent_q;
    logic [NUM_RN-1:0] sent;

    always_comb begin
      sent = '0;
      if (alloc_valid && alloc.send) sent[alloc.port] = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      room_q <= i_buf_crd_room;
      sent_q <= sent;
    end

    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q) begin
        assert ((sent & ~room_q) == '0);
        assert ((sent & sent_q) == '0);
        if (alloc_valid) assert (!(alloc.send && alloc.use_reserve));
      end
    end
  end

  // No register behind the shared gate changes across an edge with the
  // enable low. The snoop arbiter's held grant is read only while it holds.
  if (PROPERTY == "all" || PROPERTY == "cg_hold") begin : g_cg_hold
    logic [NUM_CTX+CTX_W-1:0] held_grant;
    logic                     cg_en_q;
    logic [           2047:0] state;
    logic [           2047:0] state_q;

    assign held_grant = u_dut.u_snp_arb.hold_r ?
                        {u_dut.u_snp_arb.hold_gnt_r, u_dut.u_snp_arb.hold_idx_r} : '0;
    assign state = {u_dut.ctx_room_r, u_dut.wait_any_r, u_dut.wait_ctx_r, u_dut.wait_port_r,
                    u_dut.wait_send_r, u_dut.dsnp_valid_r, u_dut.dbuf_valid_r,
                    u_dut.direct_onehot_r, u_dut.dsnp_pay_r, u_dut.dbuf_send_r,
                    u_dut.fwd_take_r, u_dut.snp_hold_r, u_dut.snp_yield_r, u_dut.buf_yield_r,
                    u_dut.fwd_used_r, u_dut.buf_used_r, u_dut.take_r, u_dut.free_r,
                    u_dut.resv_used_r, u_dut.resv_take_r, u_dut.resv_free_r,
                    u_dut.resv_room_copy_r,
                    u_dut.amo_held_r, u_dut.amo_gnt_r,
                    u_dut.u_snp_arb.mask_r, u_dut.u_snp_arb.hold_r, held_grant,
                    u_dut.u_buf_arb.mask_r, u_dut.u_free_arb.mask_r};

    always_ff @(posedge i_clk) begin
      cg_en_q <= i_cg_en;
      state_q <= state;
    end

    always_ff @(posedge i_clk) begin
      if (rst_n && !init_q && !cg_en_q) assert (state == state_q);
    end
  end

endmodule
