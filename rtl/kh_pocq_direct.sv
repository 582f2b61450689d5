// =============================================================================
// kh_pocq_direct.sv  Direct snoop path, snoop and buffer arbiters
// =============================================================================

module kh_pocq_direct
  import kh_pkg::*;
  import kh_pocq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic          [SF_BANKS-1:0] i_sf_res_valid,
    input kh_sf_res_t    [SF_BANKS-1:0] i_sf_res,
    input kh_pocq_plan_t [ NUM_TRK-1:0] i_plan,
    input logic          [ NUM_TRK-1:0] i_direct_ok,
    input kh_line_t      [ NUM_TRK-1:0] i_line,

    input  logic        [NUM_CTX-1:0] i_snp_req,
    input  kh_snp_req_t [NUM_CTX-1:0] i_snp_pay,
    output logic        [NUM_CTX-1:0] o_snp_gnt,
    output logic                      o_snp_req_valid,
    output kh_snp_req_t               o_snp_req,
    input  logic                      i_snp_req_ready,

    output logic [NUM_TRK-1:0] o_fwd_take,
    input  logic [NUM_TRK-1:0] i_fwd_cancel,
    input  logic [ NUM_RN-1:0] i_fwd_pop,

    input  logic          [NUM_CTX-1:0] i_buf_req,
    input  kh_buf_alloc_t [NUM_CTX-1:0] i_buf_pay,
    output logic          [NUM_CTX-1:0] o_buf_gnt,
    output logic                        o_buf_alloc_valid,
    output kh_buf_alloc_t               o_buf_alloc,
    input  logic                        i_buf_alloc_gnt,

    input  logic    [NUM_CTX-1:0] i_free_req,
    output logic    [NUM_CTX-1:0] o_free_gnt,
    output logic                  o_buf_free_valid,
    output kh_ctx_t               o_buf_free_ctx
);

  // ---------------------------------------------------------------------------
  // Direct snoop path
  // ---------------------------------------------------------------------------

  // One lookup result a cycle may send its first snoop and bind its buffer at
  // once, ahead of the engine requests. The bank is chosen from the result
  // alone, so the entry state is read through one mux.
  logic           [SF_BANKS-1:0] direct_cand;
  logic           [SF_BANKS-1:0] direct_bank;
  kh_sf_res_t                    direct_res;
  logic           [   TRK_W-1:0] direct_idx;
  kh_pocq_snoop_t                direct_snp;
  kh_snp_req_t                   direct_pay;
  logic           [ NUM_CTX-1:0] direct_onehot;
  logic                          direct_any;
  logic                          direct_buf_on;
  logic                          direct_snp_on;
  logic                          snp_direct;
  logic           [    RN_W-1:0] direct_port;
  logic                          direct_fwd;
  logic           [  NUM_RN-1:0] fwd_room;

  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      direct_cand[b] = i_sf_res_valid[b] && !i_sf_res[b].replay &&
                       (i_sf_res[b].damaged || i_sf_res[b].presence != '0);
    end
    direct_bank = direct_cand & (~direct_cand + 1'b1);
    direct_res  = i_sf_res[0];
    for (int b = 0; b < SF_BANKS; b++) begin
      if (direct_bank[b]) direct_res = i_sf_res[b];
    end
  end

  assign direct_idx  = direct_res.ctx[TRK_W-1:0];
  assign direct_snp  = kh_pocq_snoop(i_plan[direct_idx], direct_res);
  assign direct_any  = (direct_cand != '0) && i_direct_ok[direct_idx] && direct_snp.snoop;

  // A forward is chosen only here, where one result a cycle can reserve room
  // in the requester's forward FIFO. Every other snoop of a read is the
  // non-forwarding one.
  assign direct_port = i_snp_pay[kh_ctx_t'(direct_idx)].fwd_port;
  assign direct_fwd  = direct_snp.fwd && fwd_room[direct_port];

  always_comb begin
    direct_pay                           = '0;
    direct_pay.ctx                       = kh_ctx_t'(direct_idx);
    direct_pay.line                      = i_line[direct_idx];
    direct_pay.opcode                    = direct_fwd ? i_plan[direct_idx].op_fwd
                                                          : direct_snp.opcode;
    direct_pay.targets                   = direct_snp.targets;
    direct_pay.fwd_port                  = direct_port;
    direct_pay.fwd_txn_id                = i_snp_pay[kh_ctx_t'(direct_idx)].fwd_txn_id;
    direct_onehot                        = '0;
    direct_onehot[kh_ctx_t'(direct_idx)] = 1'b1;
  end

  // The snoop goes with its buffer without waiting for the buffer grant. The
  // tracker is the only allocator, so it counts the buffers in use itself and
  // asks only when the grant is certain. After a cycle in which the direct
  // path passed over waiting engine requests it stands aside for one cycle, so
  // a stream of results cannot starve a back-invalidation.
  logic snp_hold_r;
  logic snp_yield_r;
  logic buf_yield_r;
  logic buf_room_r;

  assign direct_buf_on = direct_any && direct_snp.buffer && buf_room_r && !buf_yield_r;
  assign direct_snp_on = direct_any && !snp_yield_r && (!direct_snp.buffer || direct_buf_on);
  assign snp_direct    = direct_snp_on && !snp_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snp_hold_r  <= 1'b0;
      snp_yield_r <= 1'b0;
      buf_yield_r <= 1'b0;
    end else begin
      snp_hold_r  <= o_snp_req_valid && !i_snp_req_ready;
      snp_yield_r <= snp_direct && (i_snp_req != '0);
      buf_yield_r <= direct_buf_on && (i_buf_req != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Forward FIFO room
  // ---------------------------------------------------------------------------

  // Each forward reserves a line in the requester's forward FIFO of the link,
  // so forwarded beats never wait there and never hold the owner's DAT
  // channel. The room returns as the beats leave, or all at once on a decline.
  localparam int FWD_SUM_W = FWD_CNT_W + 1;

  logic [NUM_RN-1:0][FWD_CNT_W-1:0] fwd_used_r;
  logic [NUM_RN-1:0]                fwd_take_port;
  logic [NUM_RN-1:0]                fwd_cancel_port;
  logic                             fwd_take_any;
  logic                             fwd_cancel_any;
  logic [  RN_W-1:0]                fwd_cancel_idx;

  assign fwd_take_any = snp_direct && direct_fwd;

  always_comb begin
    o_fwd_take = '0;
    if (fwd_take_any) o_fwd_take[direct_idx] = 1'b1;
  end

  // Snoop outcomes arrive one a cycle, so at most one entry cancels
  always_comb begin
    fwd_cancel_any = i_fwd_cancel != '0;
    fwd_cancel_idx = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      fwd_cancel_idx = fwd_cancel_idx | (i_fwd_cancel[i] ? i_snp_pay[i].fwd_port : '0);
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_RN; p++) begin
      fwd_room[p]        = int'(fwd_used_r[p]) <= FWD_DEPTH - BEATS;
      fwd_take_port[p]   = fwd_take_any && (direct_port == RN_W'(p));
      fwd_cancel_port[p] = fwd_cancel_any && (fwd_cancel_idx == RN_W'(p));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_used_r <= '0;
    end else begin
      // A stray forwarded beat from a faulty owner must not wrap the count
      for (int p = 0; p < NUM_RN; p++) begin
        logic [FWD_SUM_W-1:0] held;
        logic [FWD_SUM_W-1:0] gone;
        held = FWD_SUM_W'(fwd_used_r[p]) + (fwd_take_port[p] ? FWD_SUM_W'(BEATS) : '0);
        gone = (fwd_cancel_port[p] ? FWD_SUM_W'(BEATS) : '0) + FWD_SUM_W'(i_fwd_pop[p]);
        fwd_used_r[p] <= (held > gone) ? FWD_CNT_W'(held - gone) : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snoop requests
  // ---------------------------------------------------------------------------

  logic [NUM_CTX-1:0] snp_arb_gnt;
  logic [  CTX_W-1:0] snp_idx;
  logic [NUM_CTX-1:0] snp_first;

  assign snp_first = snp_direct ? direct_onehot : '0;

  kh_pocq_arb #(
      .N(NUM_CTX)
  ) u_snp_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_snp_req),
      .i_first  (snp_first),
      .i_ready  (i_snp_req_ready),
      .o_valid  (o_snp_req_valid),
      .o_gnt    (snp_arb_gnt),
      .o_gnt_idx(snp_idx)
  );

  // A held grant beats the direct snoop, which then goes through the engine
  assign o_snp_req = snp_direct ? direct_pay : i_snp_pay[snp_idx];
  assign o_snp_gnt = i_snp_req_ready ? snp_arb_gnt : '0;

  // ---------------------------------------------------------------------------
  // Buffer allocation
  // ---------------------------------------------------------------------------

  // A refused allocation still moves the pointer, so a request that may use
  // the reserve is never stuck behind one that may not
  logic [NUM_CTX-1:0] buf_arb_gnt;
  logic [  CTX_W-1:0] buf_idx;
  logic [NUM_CTX-1:0] free_arb_gnt;
  logic [  CTX_W-1:0] free_idx;

  logic [NUM_CTX-1:0] buf_first;

  assign buf_first = direct_buf_on ? direct_onehot : '0;

  kh_pocq_arb #(
      .N   (NUM_CTX),
      .HOLD(1'b0)
  ) u_buf_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_buf_req),
      .i_first  (buf_first),
      .i_ready  (1'b1),
      .o_valid  (o_buf_alloc_valid),
      .o_gnt    (buf_arb_gnt),
      .o_gnt_idx(buf_idx)
  );

  always_comb begin
    o_buf_alloc = i_buf_pay[buf_idx];
    if (direct_buf_on) begin
      o_buf_alloc       = '0;
      o_buf_alloc.ctx   = kh_ctx_t'(direct_idx);
      o_buf_alloc.count = 2'd1;
    end
  end

  assign o_buf_gnt = i_buf_alloc_gnt ? buf_arb_gnt : '0;

  // ---------------------------------------------------------------------------
  // Buffer count
  // ---------------------------------------------------------------------------

  // Buffers in use, counted as the line buffers count them. An atomic holds
  // three buffers, every other context one at most, and a free returns them
  // in the next cycle.
  localparam int BUF_CNT_W     = 2;
  localparam int BUF_DELTA_MAX = 3;

  logic [     DBUF_W:0] buf_used_r;
  logic [     DBUF_W:0] buf_used_nxt;
  logic                 buf_taken;
  logic [BUF_CNT_W-1:0] buf_take_cnt;
  logic [BUF_CNT_W-1:0] buf_free_cnt;

  assign buf_taken    = o_buf_alloc_valid && i_buf_alloc_gnt;
  assign buf_take_cnt = buf_taken ? o_buf_alloc.count : '0;
  assign buf_free_cnt = o_buf_free_valid ? i_buf_pay[free_idx].count : '0;
  assign buf_used_nxt = buf_used_r + (DBUF_W + 1)'(buf_take_cnt) - (DBUF_W + 1)'(buf_free_cnt);

  // The room after this cycle is chosen among seven compares of the count,
  // so the late grant only drives a mux
  localparam int ROOM_MAX = NUM_DBUF - 1 - DBUF_RESERVE;

  logic [2*BUF_DELTA_MAX:0] room_at;

  for (genvar d = 0; d <= 2 * BUF_DELTA_MAX; d++) begin : g_room
    assign room_at[d] = int'(buf_used_r) + d - BUF_DELTA_MAX <= ROOM_MAX;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_used_r <= '0;
      buf_room_r <= 1'b1;
    end else begin
      buf_used_r <= buf_used_nxt;
      buf_room_r <= room_at[BUF_DELTA_MAX+int'(buf_take_cnt)-int'(buf_free_cnt)];
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer free
  // ---------------------------------------------------------------------------

  kh_pocq_arb #(
      .N   (NUM_CTX),
      .HOLD(1'b0)
  ) u_free_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_free_req),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (o_buf_free_valid),
      .o_gnt    (free_arb_gnt),
      .o_gnt_idx(free_idx)
  );

  assign o_buf_free_ctx = kh_ctx_t'(free_idx);
  assign o_free_gnt     = free_arb_gnt;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_fwd_one_cancel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_fwd_cancel));
  for (genvar p = 0; p < NUM_RN; p++) begin : g_fwd_assert
    a_fwd_room_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(fwd_used_r[p]) <= FWD_DEPTH);
  end
  a_direct_buffer_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) direct_buf_on |-> i_buf_alloc_gnt);
  a_buffer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid |-> o_buf_alloc.count inside {2'd1, 2'd2, 2'd3});
  a_buffers_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(buf_used_r) <= NUM_DBUF);
  a_snp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_snp_req_valid && !i_snp_req_ready) |=> (o_snp_req_valid && $stable(
      o_snp_req
  )));
`endif

endmodule
