// =============================================================================
// kh_pocq_direct.sv  Direct snoop path, snoop and buffer arbiters
// =============================================================================

module kh_pocq_direct
  import kh_pkg::*;
  import kh_pocq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    input logic       [SF_BANKS-1:0]           i_sf_res_valid,
    input kh_sf_res_t [SF_BANKS-1:0]           i_sf_res,
    input logic       [ NUM_TRK-1:0]           i_direct_ok,
    input logic       [ NUM_CTX-1:0]           i_ctx_valid,
    input logic       [ NUM_TRK-1:0]           i_alloc_entry,
    input logic       [ NUM_TRK-1:0][RN_W-1:0] i_alloc_port,
    input logic       [ NUM_TRK-1:0]           i_release,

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
    input  logic          [ NUM_RN-1:0] i_buf_crd_room,
    input  logic          [NUM_TRK-1:0] i_amo_far,
    input  logic          [NUM_TRK-1:0] i_amo_held,

    input  logic    [NUM_CTX-1:0] i_free_req,
    output logic    [NUM_CTX-1:0] o_free_gnt,
    output logic                  o_buf_free_valid,
    output kh_ctx_t               o_buf_free_ctx,

    output logic o_busy
);

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic gclk;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (i_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Credit room
  // ---------------------------------------------------------------------------

  // A send allocation takes BEATS of its requester's DAT credits with its
  // buffers. The link counts a take only from the cycle after it and needs
  // the takes of one port three cycles apart, so a port offered a send
  // allocation has no room in the next two cycles. Each context registers
  // the room of its own requester, and the arbiter reads that one register
  // per request. Allocations without send need no room.
  logic [ 2**RN_W-1:0]              crd_room;
  logic [NUM_CTX-1:0][2**RN_W-1:0] ctx_port;
  logic [NUM_CTX-1:0]               ctx_send;
  logic [NUM_CTX-1:0]               ctx_reserve;
  logic [ 2**RN_W-1:0]              port_asked;
  logic [ 2**RN_W-1:0]              port_asked_r;
  logic [ 2**RN_W-1:0]              port_spaced;
  logic [NUM_CTX-1:0]               buf_arb_gnt;
  logic [NUM_CTX-1:0]               ctx_room_nxt;
  logic [NUM_CTX-1:0]               ctx_room_r;
  logic [NUM_CTX-1:0]               buf_req_ok;
  logic [NUM_CTX-1:0]               alloc_fits;
  logic [NUM_CTX-1:0]               buf_gnt;

  // Port numbers past the last RN have no room
  always_comb begin
    crd_room = '0;
    for (int p = 0; p < NUM_RN; p++) crd_room[p] = i_buf_crd_room[p];
  end

  // Send port decode per context
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_send[c]    = i_buf_pay[c].send;
      ctx_reserve[c] = i_buf_pay[c].use_reserve;
      ctx_port[c]    = '0;
      if (ctx_send[c]) ctx_port[c][i_buf_pay[c].port] = 1'b1;
    end
  end

  // The asked port is taken from the one-hot grant and each context's own
  // decoded port, to keep the payload select off the flags. A direct
  // allocation is granted as its context's request.
  always_comb begin
    port_asked = '0;
    for (int c = 0; c < NUM_CTX; c++) port_asked = port_asked | (buf_arb_gnt[c] ? ctx_port[c] : '0);
  end

  assign port_spaced = ~(port_asked | port_asked_r);

  // A context's requester and flow are fixed for its life, so a flag formed
  // while the context was valid still holds for it. An entry being allocated
  // takes the flag of its new port. A released context keeps its flag, which
  // no request reads, so the flags change only while some context is valid.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_room_nxt[c] = ctx_room_r[c];
      if (i_ctx_valid[c]) begin
        ctx_room_nxt[c] = crd_room[i_buf_pay[c].port] && port_spaced[i_buf_pay[c].port];
      end
    end
    for (int c = 0; c < NUM_TRK; c++) begin
      if (i_alloc_entry[c]) begin
        ctx_room_nxt[c] = crd_room[i_alloc_port[c]] && port_spaced[i_alloc_port[c]];
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      ctx_room_r   <= '0;
      port_asked_r <= '0;
    end else begin
      ctx_room_r   <= ctx_room_nxt;
      port_asked_r <= port_asked;
    end
  end

  // ---------------------------------------------------------------------------
  // Far atomics returning data
  // ---------------------------------------------------------------------------

  // The write path admits one far atomic that returns data per requester,
  // and its CompData waits for the requester's DAT credits. A second one of
  // the same requester holding buffers would keep them until the first ends,
  // so it is offered only while no other of its requester is past its buffer
  // grant. The entries' flags are registered per port, and the granted port
  // is registered to cover the cycle before that register sees the grant.
  logic [2**RN_W-1:0] amo_held_port;
  logic [2**RN_W-1:0] amo_gnt_port;
  logic [2**RN_W-1:0] amo_held_r;
  logic [2**RN_W-1:0] amo_gnt_r;
  logic [2**RN_W-1:0] amo_block;
  logic [NUM_CTX-1:0] ctx_amo_ok;

  always_comb begin
    amo_held_port = '0;
    amo_gnt_port  = '0;
    for (int c = 0; c < NUM_TRK; c++) begin
      if (i_amo_held[c]) amo_held_port[i_buf_pay[c].port] = 1'b1;
      if (buf_gnt[c] && i_amo_far[c]) amo_gnt_port[i_buf_pay[c].port] = 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      amo_held_r <= '0;
      amo_gnt_r  <= '0;
    end else begin
      amo_held_r <= amo_held_port;
      amo_gnt_r  <= amo_gnt_port;
    end
  end

  assign amo_block = amo_held_r | amo_gnt_r;

  always_comb begin
    ctx_amo_ok = '1;
    for (int c = 0; c < NUM_TRK; c++) begin
      ctx_amo_ok[c] = !(i_amo_far[c] && amo_block[i_buf_pay[c].port]);
    end
  end

  // ---------------------------------------------------------------------------
  // First waiter
  // ---------------------------------------------------------------------------

  // The first allocation without the reserve that the line buffers refuse
  // becomes the waiter. While it waits, only it and the reserve users are
  // offered, so the buffers freed meanwhile stay for it. Only entries
  // allocate without the reserve. A send waiter that loses its credit room
  // gives up its place, because it could not be offered. The reserve users
  // are offered only while they hold fewer than DBUF_RESERVE buffers, so a
  // stream of CopyBacks cannot take the buffers freed for the waiter.
  localparam int WAIT_GROUP  = 16;
  localparam int WAIT_COPIES = (NUM_CTX + WAIT_GROUP - 1) / WAIT_GROUP;

  logic               wait_any_r;
  logic [NUM_TRK-1:0] wait_ctx_r;
  logic [   RN_W-1:0] wait_port_r;
  logic               wait_send_r;
  logic [NUM_CTX-1:0] wait_mask;
  logic               wait_refused;
  logic               wait_load;
  logic               wait_set;
  logic               wait_gnt;
  logic               wait_room_lost;
  logic               wait_release;
  logic               wait_clear;

  logic [     DBUF_W:0] resv_used_r;
  logic [     DBUF_W:0] resv_now;
  logic                 resv_take;
  logic                 resv_free;
  logic                 resv_take_r;
  logic                 resv_free_r;
  logic                 resv_room_nxt;
  (* keep *) logic [WAIT_COPIES-1:0] resv_room_copy_r;

  // While no waiter is set, the context, port and send flag of each offer
  // are loaded, so only the valid flag waits for the refusal. While one is
  // set, the only offer without the reserve is the waiter's.
  assign wait_refused   = (buf_arb_gnt[NUM_TRK-1:0] & ~ctx_reserve[NUM_TRK-1:0] &
                           ~alloc_fits[NUM_TRK-1:0]) != '0;
  assign wait_load      = !wait_any_r && o_buf_alloc_valid;
  assign wait_set       = !wait_any_r && wait_refused;
  assign wait_gnt       = (buf_gnt[NUM_TRK-1:0] & ~ctx_reserve[NUM_TRK-1:0]) != '0;
  assign wait_room_lost = wait_send_r && !crd_room[wait_port_r];
  assign wait_release   = (i_release & wait_ctx_r) != '0;
  assign wait_clear     = wait_any_r && (wait_gnt || wait_room_lost || wait_release);

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      wait_any_r <= 1'b0;
    end else if (wait_set || wait_clear) begin
      wait_any_r <= wait_set;
    end
  end

  // The request mask reads its own copies of the waiter flag, one for each
  // group of contexts, so the flag's fan-out stays off the arbiter path. The
  // copies load the flag's next value in every cycle, so they match it from
  // the cycle after any state, and are kept apart in synthesis.
  (* keep *) logic [WAIT_COPIES-1:0] wait_any_copy_r;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      wait_any_copy_r <= '0;
    end else begin
      wait_any_copy_r <= {WAIT_COPIES{wait_set || (wait_any_r && !wait_clear)}};
    end
  end

  always_ff @(posedge gclk) begin
    if (wait_load) begin
      wait_ctx_r  <= buf_arb_gnt[NUM_TRK-1:0];
      wait_port_r <= o_buf_alloc.port;
      wait_send_r <= o_buf_alloc.send;
    end
  end

  assign wait_mask = {{(NUM_CTX - NUM_TRK) {1'b0}}, wait_ctx_r};

  // The waiter never uses the reserve, so a reserve user passes the waiter
  // term only while no waiter is set
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      buf_req_ok[c] = i_buf_req[c] && ctx_amo_ok[c] &&
                      ((ctx_reserve[c] && resv_room_copy_r[c/WAIT_GROUP]) ||
                       ((!ctx_send[c] || ctx_room_r[c]) &&
                        (!wait_any_copy_r[c/WAIT_GROUP] || wait_mask[c])));
    end
  end

  // Send requests that may be offered in this cycle, per port. The direct
  // allocation of this cycle is one of them.
  localparam int FIRST_GROUP  = 16;
  localparam int FIRST_COPIES = (NUM_TRK + FIRST_GROUP - 1) / FIRST_GROUP;

  logic [2**RN_W-1:0] port_offer;
  logic               dbuf_valid_r;
  (* keep *) logic [FIRST_COPIES-1:0] dbuf_first_r;
  (* keep *) logic                    dbuf_pay_r;
  (* keep *) logic                    dbuf_offer_r;
  logic               dbuf_send_r;
  logic [   RN_W-1:0] dbuf_port;

  always_comb begin
    port_offer = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      port_offer = port_offer | (buf_req_ok[c] ? ctx_port[c] : '0);
    end
    if (dbuf_offer_r && dbuf_send_r) port_offer[dbuf_port] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Direct snoop decision
  // ---------------------------------------------------------------------------

  // One lookup result a cycle may send its first snoop and bind its buffer
  // ahead of the engine requests. The decision reads the result alone, with
  // the plan and forward fields that the lookup carried, and is registered.
  // The snoop and the allocation leave in the next cycle from the register.
  logic           [SF_BANKS-1:0] direct_cand;
  logic           [SF_BANKS-1:0] direct_bank;
  kh_sf_res_t                    direct_res;
  logic           [ NUM_CTX-1:0] direct_onehot;
  logic                          direct_ok;
  kh_pocq_snoop_t                direct_snp;
  logic                          direct_any;
  logic           [    RN_W-1:0] direct_port;
  logic                          direct_fwd;
  logic                          decide_buf;
  logic                          decide_snp;
  logic           [ 2**RN_W-1:0] fwd_room;

  always_comb begin
    for (int b = 0; b < SF_BANKS; b++) begin
      direct_cand[b] = i_sf_res_valid[b] && !i_sf_res[b].replay &&
                       (i_sf_res[b].damaged || i_sf_res[b].presence != '0);
    end
    direct_bank = direct_cand & (~direct_cand + 1'b1);
    direct_res  = '0;
    for (int b = 0; b < SF_BANKS; b++) begin
      direct_res = direct_res | (direct_bank[b] ? i_sf_res[b] : '0);
    end
  end

  // Results name tracker entries only, so the upper contexts stay clear
  always_comb begin
    direct_onehot = '0;
    for (int c = 0; c < NUM_TRK; c++) direct_onehot[c] = direct_res.ctx == kh_ctx_t'(c);
  end

  assign direct_ok   = (direct_onehot[NUM_TRK-1:0] & i_direct_ok) != '0;
  assign direct_snp  = kh_pocq_snoop(direct_res.carry.plan, direct_res);
  assign direct_any  = (direct_cand != '0) && direct_ok && direct_snp.snoop;

  // A forward is chosen only here, where one result a cycle can reserve room
  // in the requester's forward FIFO. Every other snoop of a read is the
  // non-forwarding one.
  assign direct_port = direct_res.carry.fwd_port;
  assign direct_fwd  = direct_snp.fwd && fwd_room[direct_port];

  // The allocation is granted without waiting for the line buffers. The
  // tracker is the only allocator, so it counts the buffers in use itself and
  // decides only when the grant one cycle later is certain. A send
  // allocation also needs the requester's credit room in this cycle, and no
  // send allocation of that port offered in the cycle before or requesting
  // in this one, to keep the takes of one port three cycles apart. Nothing
  // is bound while a waiter is set.
  // After a decision that passed over waiting engine requests the path
  // stands aside for one cycle, so a stream of results cannot starve a
  // back-invalidation.
  logic snp_yield_r;
  logic buf_yield_r;
  logic buf_room;
  logic direct_send;
  logic direct_crd;

  assign direct_send = (direct_onehot[NUM_TRK-1:0] & ctx_send[NUM_TRK-1:0]) != '0;
  assign direct_crd  = !direct_send || (crd_room[direct_port] && !port_offer[direct_port] &&
                                        !port_asked_r[direct_port]);
  assign decide_buf  = direct_any && direct_snp.buffer && buf_room && direct_crd && !wait_any_r &&
                       !buf_yield_r;
  assign decide_snp = direct_any && !snp_yield_r && (!direct_snp.buffer || decide_buf);

  // ---------------------------------------------------------------------------
  // Direct snoop register
  // ---------------------------------------------------------------------------

  logic                snp_hold_r;
  logic                dsnp_valid_r;
  logic [ NUM_CTX-1:0] direct_onehot_r;
  kh_snp_req_t         dsnp_pay_r;
  logic [ NUM_TRK-1:0] fwd_take_r;
  logic                snp_direct;
  logic [ NUM_CTX-1:0] snp_first;
  logic [ NUM_CTX-1:0] buf_first;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      dsnp_valid_r <= 1'b0;
      dbuf_valid_r <= 1'b0;
      fwd_take_r   <= '0;
    end else begin
      dsnp_valid_r <= decide_snp;
      dbuf_valid_r <= decide_buf;
      fwd_take_r   <= (decide_snp && direct_fwd) ? direct_onehot[NUM_TRK-1:0] : '0;
    end
  end

  // Copies of the direct allocation flag for the arbiter's first grant, one
  // per group of entries, for the payload select and for the port offer.
  // Each starts a path into the line buffers' grant, so none drives more
  // than a group's loads. The copies are kept apart in synthesis.
  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      dbuf_first_r <= '0;
      dbuf_pay_r   <= 1'b0;
      dbuf_offer_r <= 1'b0;
    end else begin
      dbuf_first_r <= {FIRST_COPIES{decide_buf}};
      dbuf_pay_r   <= decide_buf;
      dbuf_offer_r <= decide_buf;
    end
  end

  always_ff @(posedge gclk) begin
    if (decide_snp || decide_buf) begin
      direct_onehot_r       <= direct_onehot;
      dsnp_pay_r.ctx        <= direct_res.ctx;
      dsnp_pay_r.line       <= direct_res.line;
      dsnp_pay_r.opcode     <= direct_fwd ? direct_res.carry.plan.op_fwd : direct_snp.opcode;
      dsnp_pay_r.targets    <= direct_snp.targets;
      dsnp_pay_r.fwd_port   <= direct_port;
      dsnp_pay_r.fwd_txn_id <= direct_res.carry.fwd_txn_id;
      dbuf_send_r           <= direct_send;
    end
  end

  // A held engine grant beats the registered snoop, which the entry then
  // sends through the engine with the same payload
  assign snp_direct = dsnp_valid_r && !snp_hold_r;
  assign snp_first  = snp_direct ? direct_onehot_r : '0;
  always_comb begin
    buf_first = '0;
    for (int c = 0; c < NUM_TRK; c++) buf_first[c] = dbuf_first_r[c/FIRST_GROUP] && direct_onehot_r[c];
  end

  assign o_fwd_take = fwd_take_r;
  assign dbuf_port  = dsnp_pay_r.fwd_port;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      snp_hold_r  <= 1'b0;
      snp_yield_r <= 1'b0;
      buf_yield_r <= 1'b0;
    end else begin
      snp_hold_r  <= o_snp_req_valid && !i_snp_req_ready;
      snp_yield_r <= decide_snp && ((i_snp_req & ~snp_first) != '0);
      buf_yield_r <= decide_buf && ((buf_req_ok & ~buf_first) != '0);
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

  // The room is taken in the decision cycle, so the next decision sees it
  assign fwd_take_any = decide_snp && direct_fwd;

  // Snoop outcomes arrive one a cycle, so at most one entry cancels
  always_comb begin
    fwd_cancel_any = i_fwd_cancel != '0;
    fwd_cancel_idx = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      fwd_cancel_idx = fwd_cancel_idx | (i_fwd_cancel[i] ? i_snp_pay[i].fwd_port : '0);
    end
  end

  // Port numbers past the last RN have no room
  always_comb begin
    fwd_room = '0;
    for (int p = 0; p < NUM_RN; p++) begin
      fwd_room[p]        = int'(fwd_used_r[p]) <= FWD_DEPTH - BEATS;
      fwd_take_port[p]   = fwd_take_any && (direct_port == RN_W'(p));
      fwd_cancel_port[p] = fwd_cancel_any && (fwd_cancel_idx == RN_W'(p));
    end
  end

  always_ff @(posedge gclk) begin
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

  kh_pocq_arb #(
      .N(NUM_CTX)
  ) u_snp_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_snp_req),
      .i_first  (snp_first),
      .i_ready  (i_snp_req_ready),
      .o_valid  (o_snp_req_valid),
      .o_gnt    (snp_arb_gnt),
      .o_gnt_idx(snp_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_snp_req = snp_direct ? dsnp_pay_r : i_snp_pay[snp_idx];
  assign o_snp_gnt = i_snp_req_ready ? snp_arb_gnt : '0;

  // ---------------------------------------------------------------------------
  // Buffer allocation
  // ---------------------------------------------------------------------------

  // A refused allocation still moves the pointer, so a request that may use
  // the reserve is never stuck behind one that may not. A send request whose
  // requester has no credit room is passed over, and while a waiter is set,
  // so is every other request without the reserve.
  logic [  CTX_W-1:0] buf_idx;
  logic [NUM_CTX-1:0] free_arb_gnt;
  logic [  CTX_W-1:0] free_idx;

  kh_pocq_arb #(
      .N   (NUM_CTX),
      .HOLD(1'b0)
  ) u_buf_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (buf_req_ok),
      .i_first  (buf_first),
      .i_ready  (1'b1),
      .o_valid  (o_buf_alloc_valid),
      .o_gnt    (buf_arb_gnt),
      .o_gnt_idx(buf_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    o_buf_alloc = i_buf_pay[buf_idx];
    if (dbuf_pay_r) begin
      o_buf_alloc       = '0;
      o_buf_alloc.ctx   = dsnp_pay_r.ctx;
      o_buf_alloc.count = 2'd1;
      o_buf_alloc.send  = dbuf_send_r;
      o_buf_alloc.port  = dsnp_pay_r.fwd_port;
    end
  end

  assign o_buf_gnt = buf_gnt;

  // ---------------------------------------------------------------------------
  // Buffer count
  // ---------------------------------------------------------------------------

  // Buffers in use, counted as the line buffers count them. An atomic holds
  // three buffers, every other context one at most, and a free returns them
  // in the next cycle. The take and free of a cycle are registered from the
  // one-hot grants and added one cycle later, to keep the grants off the
  // count.
  localparam int BUF_CNT_W     = 2;
  localparam int BUF_DELTA_MAX = 3;
  localparam int ROOM_MAX      = NUM_DBUF - 1 - DBUF_RESERVE;

  logic [     DBUF_W:0] buf_used_r;
  logic [     DBUF_W:0] buf_used_nxt;
  logic [BUF_CNT_W-1:0] take_nxt;
  logic [BUF_CNT_W-1:0] free_nxt;
  logic [BUF_CNT_W-1:0] take_r;
  logic [BUF_CNT_W-1:0] free_r;

  always_comb begin
    take_nxt = '0;
    free_nxt = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      take_nxt = take_nxt | (buf_gnt[c] ? i_buf_pay[c].count : '0);
      free_nxt = free_nxt | (free_arb_gnt[c] ? i_buf_pay[c].count : '0);
    end
    if (dbuf_valid_r) take_nxt = 2'd1;
  end

  assign buf_used_nxt = buf_used_r + (DBUF_W + 1)'(take_r) - (DBUF_W + 1)'(free_r);

  // Grant per context. The line buffers grant exactly the allocations that
  // this count fits, so each context's fit is formed from the count and its
  // own request ahead of the arbiter, and the grants to the contexts do not
  // wait for the line buffers' answer. A direct allocation always fits.
  logic [BUF_DELTA_MAX:0] fits_general;
  logic [BUF_DELTA_MAX:0] fits_reserve;
  logic [  NUM_CTX-1:0] ctx_fits;

  always_comb begin
    for (int k = 0; k <= BUF_DELTA_MAX; k++) begin
      fits_general[k] = (k != 0) && (int'(buf_used_nxt) + k <= NUM_DBUF - DBUF_RESERVE);
      fits_reserve[k] = (k != 0) && (int'(buf_used_nxt) + k <= NUM_DBUF);
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_fits[c] = ctx_reserve[c] ? fits_reserve[i_buf_pay[c].count] :
                                     fits_general[i_buf_pay[c].count];
    end
  end

  assign alloc_fits = ctx_fits | buf_first;
  assign buf_gnt    = buf_arb_gnt & alloc_fits;

  // The sum is the count at the start of this cycle. A decision allocates
  // one cycle later, after an engine allocation of up to three buffers that
  // it cannot see, so the room is kept for that too. A free of this cycle is
  // not counted.
  assign buf_room = int'(buf_used_nxt) + BUF_DELTA_MAX <= ROOM_MAX;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      buf_used_r <= '0;
      take_r     <= '0;
      free_r     <= '0;
    end else begin
      buf_used_r <= buf_used_nxt;
      take_r     <= take_nxt;
      free_r     <= free_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Reserve users' buffers
  // ---------------------------------------------------------------------------

  // Buffers held by CopyBacks and back-invalidation writes, each a single
  // buffer. As for the buffer count, the grant and free of a cycle are
  // registered and added one cycle later, which keeps the arbiters off the
  // count. The room flag of the next cycle leaves room for a reserve grant
  // of this one, which it cannot see, so reserve users reach four buffers
  // while a waiter waits only by grants in consecutive cycles. It is kept in
  // one copy per group of contexts, as the waiter flag.
  assign resv_take     = (buf_gnt & ctx_reserve) != '0;
  assign resv_free     = (free_arb_gnt & ctx_reserve) != '0;
  assign resv_now      = resv_used_r + (DBUF_W + 1)'(resv_take_r) - (DBUF_W + 1)'(resv_free_r);
  assign resv_room_nxt = int'(resv_now) < DBUF_RESERVE - 1;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      resv_used_r      <= '0;
      resv_take_r      <= 1'b0;
      resv_free_r      <= 1'b0;
      resv_room_copy_r <= '1;
    end else begin
      resv_used_r      <= resv_now;
      resv_take_r      <= resv_take;
      resv_free_r      <= resv_free;
      resv_room_copy_r <= {WAIT_COPIES{resv_room_nxt}};
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer free
  // ---------------------------------------------------------------------------

  kh_pocq_arb #(
      .N   (NUM_CTX),
      .HOLD(1'b0)
  ) u_free_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_free_req),
      .i_first  ('0),
      .i_ready  (1'b1),
      .o_valid  (o_buf_free_valid),
      .o_gnt    (free_arb_gnt),
      .o_gnt_idx(free_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_buf_free_ctx = kh_ctx_t'(free_idx);
  assign o_free_gnt     = free_arb_gnt;

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  assign o_busy = dsnp_valid_r || dbuf_valid_r || (fwd_take_r != '0) || (take_r != '0) ||
                  (free_r != '0) || (port_asked_r != '0) || (amo_held_r != '0) ||
                  (amo_gnt_r != '0);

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
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_room_assert
    a_room_same_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_room_r[c] && i_ctx_valid[c] && $past(i_ctx_valid[c]) |->
        $stable(i_buf_pay[c].port) && $stable(i_buf_pay[c].count) && $stable(i_buf_pay[c].send));
  end
  for (genvar c = NUM_TRK; c < NUM_CTX; c++) begin : g_victim_reserve_assert
    a_victim_reserve :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_buf_req[c] |-> i_buf_pay[c].use_reserve && !i_buf_pay[c].send);
  end
  for (genvar c = 0; c < NUM_TRK; c++) begin : g_room_alloc_assert
    a_room_alloc_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_entry[c] |=> i_ctx_valid[c] && (i_buf_pay[c].port == $past(i_alloc_port[c])));
  end
  a_direct_asks_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dbuf_valid_r |-> !i_buf_pay[buf_idx].use_reserve &&
      (i_buf_pay[buf_idx].port == dsnp_pay_r.fwd_port) &&
      (i_buf_pay[buf_idx].send == dbuf_send_r));
  a_asked_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    port_asked == ((o_buf_alloc_valid && o_buf_alloc.send) ?
                   (2 ** RN_W)'(1) << o_buf_alloc.port : '0));

  // Credit room: a send allocation follows a cycle with room and no send
  // allocation of its port
  logic [2**RN_W-1:0] crd_room_q;

  always_ff @(posedge i_clk) crd_room_q <= crd_room;

  a_send_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid && o_buf_alloc.send |-> crd_room_q[o_buf_alloc.port]);
  a_send_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid && o_buf_alloc.send |=>
      !(o_buf_alloc_valid && o_buf_alloc.send && (o_buf_alloc.port == $past(o_buf_alloc.port))) ##1
      !(o_buf_alloc_valid && o_buf_alloc.send && (o_buf_alloc.port == $past(o_buf_alloc.port, 2))));
  a_send_not_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid |-> !(o_buf_alloc.send && o_buf_alloc.use_reserve));

  // First waiter
  function automatic int wait_index(input logic [NUM_TRK-1:0] onehot);
    for (int c = 0; c < NUM_TRK; c++) if (onehot[c]) return c;
    return 0;
  endfunction

  a_waiter_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_any_r && o_buf_alloc_valid && !o_buf_alloc.use_reserve |->
      (buf_arb_gnt[NUM_TRK-1:0] & wait_ctx_r) != '0)
  else $error("an allocation without the reserve was offered past the waiter");
  a_waiter_alone_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_any_r && o_buf_alloc_valid && i_buf_alloc_gnt && !o_buf_alloc.use_reserve |->
      (o_buf_gnt[NUM_TRK-1:0] == wait_ctx_r));
  a_waiter_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_set |=> $onehot(wait_ctx_r) && (wait_ctx_r == $past(buf_arb_gnt[NUM_TRK-1:0])));
  a_waiter_requesting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_any_r |-> $onehot(wait_ctx_r) &&
      ((wait_ctx_r & i_ctx_valid[NUM_TRK-1:0] & i_buf_req[NUM_TRK-1:0]) != '0));
  a_waiter_request_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_any_r |-> !i_buf_pay[wait_index(wait_ctx_r)].use_reserve &&
      (i_buf_pay[wait_index(wait_ctx_r)].port == wait_port_r) &&
      (i_buf_pay[wait_index(wait_ctx_r)].send == wait_send_r));
  a_waiter_no_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(wait_set && decide_buf));

  // The line buffers refuse only what the tracker's own count cannot fit
  a_refusal_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid && !o_buf_alloc.use_reserve |->
      (i_buf_alloc_gnt == (int'(buf_used_nxt) + int'(o_buf_alloc.count) <=
                           NUM_DBUF - DBUF_RESERVE)));
  a_copies_equal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wait_any_copy_r == {WAIT_COPIES{wait_any_r}}) &&
    (resv_room_copy_r == {WAIT_COPIES{int'(resv_used_r) < DBUF_RESERVE - 1}}) &&
    (dbuf_first_r == {FIRST_COPIES{dbuf_valid_r}}) && (dbuf_pay_r == dbuf_valid_r) &&
    (dbuf_offer_r == dbuf_valid_r))
  else $error("a copy of the waiter or direct allocation flag differs from its source");
  a_grant_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid |-> ((buf_gnt != '0) == i_buf_alloc_gnt))
  else $error("the tracker's count and the line buffers disagree on a grant");
  a_direct_buffer_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dbuf_valid_r |-> i_buf_alloc_gnt);
  a_direct_ctx_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (direct_cand != '0) |-> int'(direct_res.ctx) < NUM_TRK);
  a_direct_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dsnp_valid_r |-> ((i_snp_req | i_buf_req) & direct_onehot_r) != '0);
  a_buffer_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid |-> o_buf_alloc.count inside {2'd1, 2'd2, 2'd3});
  a_buffers_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(buf_used_r) <= NUM_DBUF);
  a_free_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(free_r) <= int'(buf_used_r) + int'(take_r));
  a_take_matches_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_nxt == ((o_buf_alloc_valid && i_buf_alloc_gnt) ? o_buf_alloc.count : '0));
  a_free_matches_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    free_nxt == (o_buf_free_valid ? i_buf_pay[free_idx].count : '0));

  // Reserve users' buffers: a context keeps its reserve flag and count from
  // its grant to its free, and while a waiter is set the reserve users take
  // a buffer only while they hold fewer than DBUF_RESERVE
  logic [NUM_CTX-1:0] held_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_q <= '0;
    else held_q <= (held_q | buf_gnt) & ~free_arb_gnt;
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_held_assert
    a_held_request_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      held_q[c] |-> $stable(i_buf_pay[c].use_reserve) && $stable(i_buf_pay[c].count))
    else $error("context %0d changed its reserve flag or count while holding buffers", c);
    a_free_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) free_arb_gnt[c] |-> held_q[c]);
  end

  a_reserve_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_buf_alloc_valid && o_buf_alloc.use_reserve |-> o_buf_alloc.count == 2'd1);
  a_reserve_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_any_r && resv_take |-> int'(resv_now) < DBUF_RESERVE)
  else $error("a reserve user took a buffer past its share while a waiter waits");
  a_reserve_in_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resv_now <= buf_used_nxt)
  else $error("reserve users counted with more buffers than are in use");

  a_snp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_snp_req_valid && !i_snp_req_ready) |=> (o_snp_req_valid && $stable(
      o_snp_req
  )));

  // Far atomics returning data: one per port past its buffer grant. A waiter
  // is never held back by this rule, because while it waits no other entry
  // without the reserve is granted, and the direct path binds no atomic.
  for (genvar p = 0; p < NUM_RN; p++) begin : g_amo_assert
    logic [NUM_TRK-1:0] amo_port_held;

    always_comb begin
      for (int c = 0; c < NUM_TRK; c++) begin
        amo_port_held[c] = i_amo_held[c] && (i_buf_pay[c].port == RN_W'(p));
      end
    end

    a_amo_one_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(amo_port_held))
    else $error("two far atomics of port %0d hold their buffer grant", p);
  end
  for (genvar c = 0; c < NUM_TRK; c++) begin : g_amo_entry_assert
    a_amo_held_after_grant :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_amo_held[c] && !$past(i_amo_held[c]) |-> $past(buf_gnt[c] && i_amo_far[c]));
  end
  a_amo_waiter_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wait_any_r |-> (wait_ctx_r & ~ctx_amo_ok[NUM_TRK-1:0]) == '0)
  else $error("the waiter is held back by a far atomic of its requester");
  a_amo_not_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    dbuf_valid_r |-> (direct_onehot_r[NUM_TRK-1:0] & i_amo_far) == '0);

  // Gated registers hold while the enable is low
  a_cg_hold_direct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((direct_cand != '0) || dsnp_valid_r || dbuf_valid_r || (fwd_take_r != '0) || snp_hold_r ||
     snp_yield_r || buf_yield_r) |-> i_cg_en)
  else $error("direct snoop registers change with their clock enable low");
  a_cg_hold_arb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_snp_req | i_buf_req | i_free_req) != '0) |-> i_cg_en)
  else $error("snoop and buffer arbiters move with their clock enable low");
  a_cg_hold_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ctx_room_nxt != ctx_room_r) || (port_asked != port_asked_r) |-> i_cg_en)
  else $error("credit room flags change with their clock enable low");
  a_cg_hold_waiter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (wait_set || wait_clear || wait_load) |-> i_cg_en)
  else $error("first waiter changes with its clock enable low");
  a_cg_hold_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_fwd_pop != '0) || (i_fwd_cancel != '0) || (buf_used_nxt != buf_used_r) ||
     (take_nxt != take_r) || (free_nxt != free_r)) |-> i_cg_en)
  else $error("forward room or buffer count changes with its clock enable low");
  a_cg_hold_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((resv_now != resv_used_r) || (resv_take != resv_take_r) || (resv_free != resv_free_r) ||
     (resv_room_copy_r != {WAIT_COPIES{resv_room_nxt}})) |->
      i_cg_en)
  else $error("reserve users' count changes with its clock enable low");
  a_cg_hold_amo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((amo_held_port != amo_held_r) || (amo_gnt_port != amo_gnt_r)) |-> i_cg_en)
  else $error("far atomic flags change with their clock enable low");
`endif

endmodule
