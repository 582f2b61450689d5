// =============================================================================
// kh_admit.sv  Request admission, QoS classes and retry credits
// =============================================================================

module kh_admit
  import kh_pkg::*;
(
    input logic    i_clk,
    input logic    i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the links classify, the snoop filter takes its ways
    input kh_cfg_t i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    i_enable,

    input  logic         [NUM_RN-1:0] i_req_valid,
    input  kh_req_flit_t [NUM_RN-1:0] i_req_flit,
    input  kh_req_tag_t  [NUM_RN-1:0] i_req_tag,
    output logic         [NUM_RN-1:0] o_req_ready,

    output logic      [    1:0] o_alloc_valid,
    output kh_alloc_t [    1:0] o_alloc,
    input  logic      [TRK_W:0] i_free_cnt,
    input  logic      [TRK_W:0] i_low_cnt,
    input  logic      [TRK_W:0] i_closing_cnt,

    output logic         [NUM_RN-1:0] o_rsp_valid,
    output kh_rsp_flit_t [NUM_RN-1:0] o_rsp_flit,
    input  logic         [NUM_RN-1:0] i_rsp_ready,

    output logic        o_busy,
    output logic        o_cg_en,
    output logic        o_err_valid,
    output kh_err_evt_t o_err
);

  localparam int LANES = 2;
  localparam int CLASSES = 2;
  localparam int LOW = 0;
  localparam int HIGH = 1;
  localparam int CNT_W = TRK_W + 1;
  localparam int SUM_W = CNT_W + 2;
  localparam int OWED_W = TXN_ID_W + 1;
  localparam int BUD_W = 2;
  localparam int RSP_DEPTH = 2;

  typedef logic [OWED_W-1:0] owed_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  owed_t [ NUM_RN-1:0][CLASSES-1:0] owed_r;
  owed_t [ NUM_RN-1:0][CLASSES-1:0] granted_r;
  logic  [CLASSES-1:0][  CNT_W-1:0] reserved_r;
  logic  [    CNT_W:0]              reserved_sum_r;
  logic  [CLASSES-1:0]              reject_spent_r;
  logic  [  SUM_W-1:0]              claimed_base_r;
  logic  [  SUM_W-1:0]              low_spare_base_r;
  logic                             token_r;
  logic  [  SUM_W-1:0]              period_cnt_r;
  logic  [  CNT_W-1:0]              free_prev_r;
  logic  [        1:0]              alloc_prev_r;
  logic  [  SUM_W-1:0]              freed_r;
  logic  [ NUM_RN-1:0][CLASSES-1:0] consume_r;
  logic  [ NUM_RN-1:0][CLASSES-1:0] retry_r;
  logic  [CLASSES-1:0][        1:0] consumed_prev;

  owed_t [ NUM_RN-1:0][CLASSES-1:0] owed_nxt;
  owed_t [ NUM_RN-1:0][CLASSES-1:0] granted_nxt;
  logic  [CLASSES-1:0][  CNT_W-1:0] reserved_nxt;
  logic  [    CNT_W:0]              reserved_sum_nxt;
  logic  [CLASSES-1:0]              reject_spent_nxt;
  logic  [  SUM_W-1:0]              claimed_base_nxt;
  logic  [  SUM_W-1:0]              low_spare_base_nxt;
  logic  [  SUM_W-1:0]              period_cnt_nxt;
  logic  [  SUM_W-1:0]              freed_nxt;
  logic  [ NUM_RN-1:0][CLASSES-1:0] consume_nxt;
  logic  [ NUM_RN-1:0][CLASSES-1:0] retry_nxt;

  // ---------------------------------------------------------------------------
  // Clock gate
  // ---------------------------------------------------------------------------

  logic gclk;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  // ---------------------------------------------------------------------------
  // Head decode
  // ---------------------------------------------------------------------------

  logic  [ NUM_RN-1:0]              head;
  logic  [ NUM_RN-1:0]              legal;
  logic  [ NUM_RN-1:0]              resend;
  logic  [ NUM_RN-1:0]              high;
  logic  [ NUM_RN-1:0]              lane1;
  logic  [ NUM_RN-1:0]              has_credit;
  logic  [ NUM_RN-1:0]              reject;
  logic  [ NUM_RN-1:0]              usable;
  logic  [ NUM_RN-1:0]              fresh;
  logic  [  LANES-1:0][ NUM_RN-1:0] in_lane;
  logic  [CLASSES-1:0][ NUM_RN-1:0] in_class;
  logic  [ NUM_RN-1:0][CLASSES-1:0] credit_left;

  // Credits spent last cycle leave the counters one cycle late, so the
  // credit check takes them off here from registers alone. At most one was
  // spent, so the check is a test for zero and one, which has no carry chain.
  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      for (int c = 0; c < CLASSES; c++) begin
        credit_left[n][c] = (granted_r[n][c] != '0) &&
                            !(consume_r[n][c] && (granted_r[n][c] == OWED_W'(1)));
      end
    end
  end

  // Every bit below was stored with the flit as it arrived
  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      head[n] = i_req_valid[n] && i_enable;
      legal[n] = i_req_tag[n].legal;
      resend[n] = i_req_tag[n].resend;
      high[n] = i_req_tag[n].high;
      lane1[n] = i_req_tag[n].lane1;
      has_credit[n] = resend[n] && i_req_tag[n].pcrd_ok && credit_left[n][high[n]];
      reject[n] = head[n] && (!legal[n] || (resend[n] && !has_credit[n]));
      usable[n] = head[n] && !reject[n];
      fresh[n] = usable[n] && !resend[n];
      in_lane[0][n] = !lane1[n];
      in_lane[1][n] = lane1[n];
      in_class[LOW][n] = !high[n];
      in_class[HIGH][n] = high[n];
    end
  end

  // ---------------------------------------------------------------------------
  // Entry budget
  // ---------------------------------------------------------------------------

  logic signed [SUM_W-1:0] free_count;
  logic signed [SUM_W-1:0] low_count;
  logic signed [SUM_W-1:0] claimed;
  logic signed [SUM_W-1:0] claimed_full;
  logic signed [SUM_W-1:0] free_closing;
  logic signed [SUM_W-1:0] low_spare;
  logic signed [SUM_W-1:0] low_limit;
  logic signed [SUM_W-1:0] low_limit_full;
  logic        [BUD_W-1:0] budget_init;
  logic        [BUD_W-1:0] grant_init;
  logic        [BUD_W-1:0] avail_init;
  logic        [BUD_W-1:0] cap_init;
  logic        [      1:0] inflight;
  logic        [      1:0] fresh_inflight;
  logic        [      1:0] fresh_inflight_low;

  // Each budget is a count less what is claimed on it, saturated to 0 to 3.
  // The register terms and constants are summed apart from the tracker's
  // counts and met by two compares, so a count passes at most one adder and
  // a compare on its way to the ready.
  function automatic logic [BUD_W-1:0] budget_of(input logic none, input logic full,
                                                 input logic [BUD_W-1:0] have,
                                                 input logic [BUD_W-1:0] need);
    if (none) return '0;
    if (full) return '1;
    return have - need;
  endfunction

  assign inflight           = 2'(o_alloc_valid[0]) + 2'(o_alloc_valid[1]);
  assign fresh_inflight     = 2'(o_alloc_valid[0] && !o_alloc[0].credited) +
                              2'(o_alloc_valid[1] && !o_alloc[1].credited);
  assign fresh_inflight_low = 2'(o_alloc_valid[0] && !o_alloc[0].credited && !o_alloc[0].high) +
                              2'(o_alloc_valid[1] && !o_alloc[1].credited && !o_alloc[1].high);

  // Free and low counts lag the allocations presented this cycle by one, and
  // the reserved counts lag the credits spent last cycle by one. A credited
  // allocation on o_alloc is therefore counted in both, and is left out of
  // the allocations here instead of being taken off the reserved counts. A
  // credit spent by an error completion is added back. That credit and the
  // reserved counts are folded into the claim bases a cycle ahead, so only
  // the allocations on o_alloc are added here.
  assign claimed        = claimed_base_r + SUM_W'(fresh_inflight);
  assign claimed_full   = claimed + SUM_W'((1 << BUD_W) - 1);
  assign low_spare      = low_spare_base_r - SUM_W'(fresh_inflight_low);
  assign low_limit      = low_spare - SUM_W'(i_cfg.high_reserve);
  assign low_limit_full = low_limit - SUM_W'((1 << BUD_W) - 1);
  assign free_closing   = SUM_W'(i_free_cnt) + SUM_W'(i_closing_cnt);

  // Signed copies of the counts, because claimed and low_limit can be
  // negative and a compare with an unsigned operand would be unsigned
  assign free_count = SUM_W'(i_free_cnt);
  assign low_count  = SUM_W'(i_low_cnt);

  // Fresh requests take only free entries that no credit claims. Credits may
  // also be granted against closing entries, which free once their CompAck
  // arrives, and a credited resend then waits for a free entry.
  assign budget_init = budget_of(
      free_count <= claimed,
      free_count >= claimed_full,
      BUD_W'(i_free_cnt),
      BUD_W'(claimed)
  );
  assign grant_init = budget_of(
      free_closing <= claimed,
      free_closing >= claimed_full,
      BUD_W'(free_closing),
      BUD_W'(claimed)
  );
  assign avail_init = budget_of(
      free_count <= SUM_W'(inflight),
      free_count >= SUM_W'(inflight) + SUM_W'((1 << BUD_W) - 1),
      BUD_W'(i_free_cnt),
      BUD_W'(inflight)
  );
  assign cap_init = budget_of(
      low_limit <= low_count,
      low_limit_full >= low_count,
      BUD_W'(low_limit),
      BUD_W'(i_low_cnt)
  );

  // ---------------------------------------------------------------------------
  // Claims on free entries
  // ---------------------------------------------------------------------------

  logic [CLASSES-1:0][ NUM_RN-1:0] owed_nz;
  logic [CLASSES-1:0]              owed_any;
  logic [ NUM_RN-1:0]              rsp_full;
  logic [CLASSES-1:0][ NUM_RN-1:0] grant_cand;
  logic [  LANES-1:0][CLASSES-1:0] fresh_want;
  logic [  LANES-1:0][CLASSES-1:0] fresh_ok;
  logic [CLASSES-1:0]              grant_ok;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      for (int n = 0; n < NUM_RN; n++) owed_nz[c][n] = (owed_r[n][c] != '0);
      owed_any[c]   = (owed_nz[c] != '0);
      grant_cand[c] = owed_nz[c] & ~rsp_full;
      for (int l = 0; l < LANES; l++) begin
        fresh_want[l][c] = ((fresh & in_lane[l] & in_class[c]) != '0);
      end
    end
  end

  // Entries go to high first. With the low token set the order flips, so the
  // next free entry reaches a low request even under sustained high load.
  // Owed ports of both classes are granted before fresh requests take what is
  // left. The grants then depend on registers only, which keeps the request
  // flits off the credit counters.
  //
  // The fresh passes are formed for every set of wanting lanes and classes
  // from the budgets left by the grants, and the wanting set, which comes
  // from the request heads, picks one of them last.
  localparam int WANT_WAYS = 1 << (LANES * CLASSES);

  logic [WANT_WAYS-1:0][LANES-1:0][CLASSES-1:0] fresh_ok_way;

  always_comb begin
    logic [BUD_W-1:0] budget;
    logic [BUD_W-1:0] grant_budget;
    logic [BUD_W-1:0] cap;
    logic [BUD_W-1:0] way_budget;
    logic [BUD_W-1:0] way_cap;
    logic [LANES-1:0][CLASSES-1:0] want;
    int               c;

    budget       = budget_init;
    grant_budget = grant_init;
    cap          = cap_init;
    grant_ok     = '0;
    for (int pass = 0; pass < CLASSES; pass++) begin
      c = token_r ? pass : (CLASSES - 1 - pass);
      if ((grant_cand[c] != '0) && (grant_budget != '0) && ((c == HIGH) || (cap != '0))) begin
        grant_ok[c]  = 1'b1;
        grant_budget = grant_budget - 1'b1;
        if (budget != '0) budget = budget - 1'b1;
        if (c == LOW) cap = cap - 1'b1;
      end
    end
    for (int w = 0; w < WANT_WAYS; w++) begin
      want            = (LANES * CLASSES)'(w);
      way_budget      = budget;
      way_cap         = cap;
      fresh_ok_way[w] = '0;
      for (int pass = 0; pass < CLASSES; pass++) begin
        c = token_r ? pass : (CLASSES - 1 - pass);
        for (int l = 0; l < LANES; l++) begin
          if (want[l][c] && (way_budget != '0) && ((c == HIGH) || (way_cap != '0))) begin
            fresh_ok_way[w][l][c] = 1'b1;
            way_budget            = way_budget - 1'b1;
            if (c == LOW) way_cap = way_cap - 1'b1;
          end
        end
      end
    end
  end

  assign fresh_ok = fresh_ok_way[fresh_want];

  // ---------------------------------------------------------------------------
  // Lane pick
  // ---------------------------------------------------------------------------

  // Round-robin helpers: bit i of below_any is set when a bit below i is set
  function automatic logic [NUM_RN-1:0] below_any(input logic [NUM_RN-1:0] vec);
    logic [NUM_RN-1:0] acc;
    acc = vec << 1;
    for (int span = 1; span < NUM_RN; span = span * 2) acc = acc | (acc << span);
    return acc;
  endfunction

  function automatic logic [NUM_RN-1:0] rr_pick(input logic [NUM_RN-1:0] req,
                                                input logic [NUM_RN-1:0] mask);
    logic [NUM_RN-1:0] masked;
    masked = req & mask;
    if (masked != '0) return masked & ~below_any(masked);
    return req & ~below_any(req);
  endfunction

  // Next pointer, one above the pick. The bits above the lowest request are
  // those above any request, so the pick's prefix is not formed a second time.
  function automatic logic [NUM_RN-1:0] rr_next(input logic [NUM_RN-1:0] req,
                                                input logic [NUM_RN-1:0] mask);
    logic [NUM_RN-1:0] masked;
    masked = req & mask;
    if (masked != '0) return below_any(masked);
    return below_any(req);
  endfunction

  logic [ LANES-1:0][CLASSES-1:0][NUM_RN-1:0] lane_gnt;
  logic [ LANES-1:0][CLASSES-1:0][  RN_W-1:0] lane_gnt_idx;
  logic [ LANES-1:0][CLASSES-1:0]             lane_advance;
  logic [ LANES-1:0]                          lane_pick;
  logic [ LANES-1:0]                          lane_high;
  logic [ LANES-1:0][   RN_W-1:0]             lane_port;
  logic [NUM_RN-1:0]                          alloc_take;
  logic                                       first_class;

  assign first_class = !token_r;

  // A credited resend is taken only onto a free entry. Lane 1 needs a second
  // one when lane 0 may take a resend too. A fresh request on either lane
  // implies a free entry beyond every credit, so it never competes here.
  logic [LANES-1:0] resend_room;

  assign resend_room[0] = avail_init != '0;
  assign resend_room[1] = (avail_init > BUD_W'(1)) ||
                          ((avail_init != '0) && ((usable & in_lane[0] & resend) == '0));

  // Each lane arbiter forms its pick and next pointer for the four values of
  // the lane's resend room and fresh allowance, which come late through the
  // budgets and choose among them last
  localparam int ROOM_WAYS = 4;

  logic [LANES-1:0][CLASSES-1:0][   NUM_RN-1:0]             lane_mask_r;
  logic [LANES-1:0][CLASSES-1:0][ROOM_WAYS-1:0][NUM_RN-1:0] lane_way_gnt;
  logic [LANES-1:0][CLASSES-1:0][ROOM_WAYS-1:0][NUM_RN-1:0] lane_way_mask;
  logic [LANES-1:0][CLASSES-1:0][ROOM_WAYS-1:0]             lane_way_any;
  logic [LANES-1:0][CLASSES-1:0][          1:0]             lane_way;
  logic [LANES-1:0][CLASSES-1:0]                            lane_any;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < CLASSES; c++) begin
        for (int w = 0; w < ROOM_WAYS; w++) begin
          logic [NUM_RN-1:0] cand;
          cand = usable & in_lane[l] & in_class[c] &
                 ((resend & {NUM_RN{w[1]}}) | (~resend & {NUM_RN{w[0]}}));
          lane_way_gnt[l][c][w] = rr_pick(cand, lane_mask_r[l][c]);
          lane_way_mask[l][c][w] = rr_next(cand, lane_mask_r[l][c]);
          lane_way_any[l][c][w] = (cand != '0);
        end
        lane_way[l][c]     = {resend_room[l], fresh_ok[l][c]};
        lane_gnt[l][c]     = lane_way_gnt[l][c][lane_way[l][c]];
        lane_any[l][c]     = lane_way_any[l][c][lane_way[l][c]];
        lane_gnt_idx[l][c] = '0;
        for (int n = 0; n < NUM_RN; n++) begin
          lane_gnt_idx[l][c] = lane_gnt_idx[l][c] | (RN_W'(n) & {RN_W{lane_gnt[l][c][n]}});
        end
      end
    end
  end

  always_ff @(posedge gclk) begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (!i_rst_n) begin
          lane_mask_r[l][c] <= '1;
        end else if (lane_advance[l][c]) begin
          lane_mask_r[l][c] <= lane_way_mask[l][c][lane_way[l][c]];
        end
      end
    end
  end

  always_comb begin
    alloc_take   = '0;
    lane_advance = '0;
    for (int l = 0; l < LANES; l++) begin
      lane_pick[l] = (lane_any[l] != '0);
      lane_high[l] = lane_any[l][first_class] ? first_class : !first_class;
      lane_port[l] = lane_gnt_idx[l][lane_high[l]];
      if (lane_pick[l]) begin
        lane_advance[l][lane_high[l]] = 1'b1;
        alloc_take = alloc_take | lane_gnt[l][lane_high[l]];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Credit grants
  // ---------------------------------------------------------------------------

  logic [CLASSES-1:0][NUM_RN-1:0] grant_gnt;
  logic [CLASSES-1:0][  RN_W-1:0] grant_idx;
  logic [CLASSES-1:0]             grant_fire;
  logic [ NUM_RN-1:0]             grant_here;
  logic [ NUM_RN-1:0]             grant_high;

  for (genvar c = 0; c < CLASSES; c++) begin : g_grant
    kh_rr_arb #(
        .N(NUM_RN)
    ) u_arb (
        .i_clk    (gclk),
        .i_rst_n  (i_rst_n),
        .i_req    (grant_cand[c]),
        .i_advance(grant_fire[c]),
        .o_gnt    (grant_gnt[c]),
        .o_gnt_idx(grant_idx[c])
    );
  end

  // Both classes may grant in one cycle. On the same port the class that
  // comes second in the entry order waits.
  always_comb begin
    grant_fire[first_class] = grant_ok[first_class];
    grant_fire[!first_class] = grant_ok[!first_class] &&
                               !(grant_ok[first_class] &&
                                 (grant_idx[0] == grant_idx[1]));
    grant_here = '0;
    grant_high = '0;
    for (int c = 0; c < CLASSES; c++) begin
      if (grant_fire[c]) begin
        grant_here = grant_here | grant_gnt[c];
        if (c == HIGH) grant_high = grant_gnt[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retry and error completion
  // ---------------------------------------------------------------------------

  logic [NUM_RN-1:0] retry;
  logic [NUM_RN-1:0] reject_cand;
  logic [NUM_RN-1:0] reject_gnt;
  logic [  RN_W-1:0] reject_idx;
  logic              reject_fire;

  // RetryAck needs no allocation slot, so every port may be answered at once
  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      retry[n] = fresh[n] && !fresh_ok[lane1[n]][high[n]] && !rsp_full[n] && !grant_here[n];
    end
  end

  assign reject_cand = reject & ~rsp_full & ~grant_here;
  assign reject_fire = (reject_cand != '0);

  // One error completion a cycle keeps every one of them in the error log.
  // The round-robin pick is formed for each of the four ways the two credit
  // grants can fire, and the fired grants choose last, because they come
  // from the tracker's counts through the budgets.
  localparam int FIRE_WAYS = 1 << CLASSES;

  logic [   NUM_RN-1:0]             reject_mask_r;
  logic [FIRE_WAYS-1:0][NUM_RN-1:0] reject_way_cand;
  logic [FIRE_WAYS-1:0][NUM_RN-1:0] reject_way_gnt;
  logic [FIRE_WAYS-1:0][NUM_RN-1:0] reject_way_mask;

  always_comb begin
    for (int w = 0; w < FIRE_WAYS; w++) begin
      reject_way_cand[w] = reject & ~rsp_full;
      for (int c = 0; c < CLASSES; c++) begin
        if (w[c]) reject_way_cand[w] = reject_way_cand[w] & ~grant_gnt[c];
      end
      reject_way_gnt[w] = rr_pick(reject_way_cand[w], reject_mask_r);
      if (reject_way_cand[w] != '0) begin
        reject_way_mask[w] = rr_next(reject_way_cand[w], reject_mask_r);
      end else begin
        reject_way_mask[w] = reject_mask_r;
      end
    end
  end

  assign reject_gnt = reject_way_gnt[grant_fire];

  always_comb begin
    reject_idx = '0;
    for (int n = 0; n < NUM_RN; n++) begin
      reject_idx = reject_idx | (RN_W'(n) & {RN_W{reject_gnt[n]}});
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      reject_mask_r <= '1;
    end else begin
      reject_mask_r <= reject_way_mask[grant_fire];
    end
  end

  assign o_req_ready = alloc_take | retry | reject_gnt;

  // ---------------------------------------------------------------------------
  // Response FIFOs
  // ---------------------------------------------------------------------------

  // A PCrdGrant to an empty FIFO goes straight to the egress and is queued
  // only if the egress does not take it. Grants depend on registers alone, so
  // the bypass keeps the request flits off the egress.
  logic [NUM_RN-1:0] rsp_push;
  logic [NUM_RN-1:0] rsp_pop;

  for (genvar n = 0; n < NUM_RN; n++) begin : g_rsp
    kh_rsp_flit_t                             rsp;
    kh_rsp_flit_t                             grant_flit;
    kh_rsp_flit_t                             queued_flit;
    logic                                     empty;
    logic                                     bypass;
    logic         [$clog2(RSP_DEPTH + 1)-1:0] count;

    assign bypass = empty && grant_here[n];
    assign rsp_push[n] = (grant_here[n] && !(bypass && i_rsp_ready[n])) || retry[n] ||
                         reject_gnt[n];
    assign rsp_pop[n]  = !empty && i_rsp_ready[n];

    always_comb begin
      grant_flit           = '0;
      grant_flit.src_id    = NODE_HN;
      grant_flit.tgt_id    = kh_node_id_t'(n);
      grant_flit.opcode    = RSP_PCRD_GRANT;
      grant_flit.pcrd_type = PCRD_W'(grant_high[n]);
    end

    always_comb begin
      rsp        = '0;
      rsp.src_id = NODE_HN;
      rsp.tgt_id = kh_node_id_t'(n);
      if (grant_here[n]) begin
        rsp.opcode    = RSP_PCRD_GRANT;
        rsp.pcrd_type = PCRD_W'(grant_high[n]);
      end else if (retry[n]) begin
        rsp.opcode    = RSP_RETRY_ACK;
        rsp.txn_id    = i_req_flit[n].txn_id;
        rsp.pcrd_type = PCRD_W'(high[n]);
      end else begin
        rsp.opcode   = RSP_COMP;
        rsp.txn_id   = i_req_flit[n].txn_id;
        rsp.resp_err = ERR_NDERR;
      end
    end

    kh_fifo #(
        .WIDTH($bits(kh_rsp_flit_t)),
        .DEPTH(RSP_DEPTH)
    ) u_fifo (
        .i_clk  (gclk),
        .i_rst_n(i_rst_n),
        .i_push (rsp_push[n]),
        .i_data (rsp),
        .i_pop  (rsp_pop[n]),
        .o_data (queued_flit),
        .o_empty(empty),
        .o_full (rsp_full[n]),
        .o_count(count)
    );

    assign o_rsp_valid[n] = !empty || grant_here[n];
    assign o_rsp_flit[n]  = empty ? grant_flit : queued_flit;

    logic unused_count;
    assign unused_count = ^count;
  end

  // ---------------------------------------------------------------------------
  // Owed and granted credits
  // ---------------------------------------------------------------------------

  logic [NUM_RN-1:0] consume;

  // A resend that turns out malformed still returns its reserved entry
  assign consume = o_req_ready & resend & has_credit;

  // Credits spent last cycle, per class
  always_comb begin
    consumed_prev = '0;
    for (int n = 0; n < NUM_RN; n++) begin
      for (int c = 0; c < CLASSES; c++) begin
        if (consume_r[n][c]) consumed_prev[c] = consumed_prev[c] + 1'b1;
      end
    end
  end

  // A RetryAck owes its credit from the next cycle and a spent credit leaves
  // the counters in the next cycle. Both are registered first to keep the
  // request flits off the counter adders.
  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      for (int c = 0; c < CLASSES; c++) begin
        consume_nxt[n][c] = consume[n] && (high[n] == 1'(c));
        retry_nxt[n][c]   = retry[n] && (high[n] == 1'(c));
        owed_nxt[n][c]    = owed_r[n][c] + OWED_W'(retry_r[n][c]) -
                            OWED_W'(grant_fire[c] && grant_gnt[c][n]);
        granted_nxt[n][c] = granted_r[n][c] + OWED_W'(grant_fire[c] && grant_gnt[c][n]) -
                            OWED_W'(consume_r[n][c]);
      end
    end
    for (int c = 0; c < CLASSES; c++) begin
      reserved_nxt[c]     = reserved_r[c] + CNT_W'(grant_fire[c]) - CNT_W'(consumed_prev[c]);
      reject_spent_nxt[c] = (reject_gnt & resend & has_credit & in_class[c]) != '0;
    end
    reserved_sum_nxt = (CNT_W + 1)'(reserved_nxt[LOW]) + (CNT_W + 1)'(reserved_nxt[HIGH]);
  end

  // Claim bases of the next cycle. The spent credit comes late through the
  // error completion pick, so both outcomes are formed and it selects last.
  logic [SUM_W-1:0] claimed_kept;
  logic [SUM_W-1:0] low_spare_kept;

  assign claimed_kept       = SUM_W'(reserved_sum_nxt);
  assign low_spare_kept     = SUM_W'(NUM_TRK) - SUM_W'(reserved_nxt[LOW]);
  assign claimed_base_nxt   = (reject_spent_nxt != '0) ? claimed_kept - 1'b1 : claimed_kept;
  assign low_spare_base_nxt = reject_spent_nxt[LOW] ? low_spare_kept + 1'b1 : low_spare_kept;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      owed_r           <= '0;
      granted_r        <= '0;
      reserved_r       <= '0;
      reserved_sum_r   <= '0;
      reject_spent_r   <= '0;
      claimed_base_r   <= '0;
      low_spare_base_r <= SUM_W'(NUM_TRK);
      consume_r        <= '0;
      retry_r          <= '0;
    end else begin
      owed_r           <= owed_nxt;
      granted_r        <= granted_nxt;
      reserved_r       <= reserved_nxt;
      reserved_sum_r   <= reserved_sum_nxt;
      reject_spent_r   <= reject_spent_nxt;
      claimed_base_r   <= claimed_base_nxt;
      low_spare_base_r <= low_spare_base_nxt;
      consume_r        <= consume_nxt;
      retry_r          <= retry_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Low-class token
  // ---------------------------------------------------------------------------

  logic signed [SUM_W-1:0] freed;
  logic        [SUM_W-1:0] period_sum;
  logic                    period_wrap;
  logic                    low_demand;
  logic                    low_alloc;
  logic                    token_nxt;
  logic                    period_clear;

  // Entries released last cycle: the change in the free count plus the
  // allocations it had not yet counted
  assign freed = SUM_W'(i_free_cnt) + SUM_W'(alloc_prev_r) - SUM_W'(free_prev_r);

  assign period_sum = period_cnt_r + freed_r;
  assign period_wrap = (i_cfg.low_grant_period != '0) &&
                       (period_sum >= SUM_W'(i_cfg.low_grant_period));
  logic [NUM_RN-1:0] retry_low_r;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) retry_low_r[n] = retry_r[n][LOW];
  end

  assign low_demand = owed_any[LOW] || (retry_low_r != '0) || (reserved_r[LOW] != '0) ||
                      ((usable & in_class[LOW]) != '0);
  assign low_alloc = (lane_pick[0] && !lane_high[0]) || (lane_pick[1] && !lane_high[1]);
  assign token_nxt = low_demand && ((token_r && !low_alloc) || period_wrap);

  // The period count can move with nothing freed. It wraps again while it
  // still holds a whole period, and it clears once the period is written to
  // zero, so both cases keep the clock running.
  assign period_clear   = (i_cfg.low_grant_period == '0) && (period_cnt_r != '0);
  assign period_cnt_nxt = period_wrap ? (period_sum - SUM_W'(i_cfg.low_grant_period)) :
                          (i_cfg.low_grant_period == '0) ? '0 : period_sum;
  assign freed_nxt      = (freed > 0) ? SUM_W'(freed) : '0;

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      token_r      <= 1'b0;
      period_cnt_r <= '0;
      free_prev_r  <= CNT_W'(NUM_TRK);
      alloc_prev_r <= '0;
      freed_r      <= '0;
    end else begin
      token_r      <= token_nxt;
      period_cnt_r <= period_cnt_nxt;
      free_prev_r  <= i_free_cnt;
      alloc_prev_r <= inflight;
      freed_r      <= freed_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation and error outputs
  // ---------------------------------------------------------------------------

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      o_alloc_valid <= '0;
      o_err_valid   <= 1'b0;
    end else begin
      o_alloc_valid <= lane_pick;
      o_err_valid   <= reject_fire;
    end
  end

  // The picked flit and the rejected address are taken through one-hot
  // selects on the grants, and the far-atomic region is checked on every
  // port beside the pick
  logic         [NUM_RN-1:0] far;
  kh_req_flit_t [ LANES-1:0] lane_flit;
  logic         [ LANES-1:0] lane_resend;
  logic         [ LANES-1:0] lane_far;
  kh_alloc_t    [ LANES-1:0] lane_alloc;
  logic                      reject_legal;
  kh_addr_t                  reject_addr;
  kh_err_evt_t               reject_err;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) far[n] = kh_amo_is_far(i_cfg.amo_region, i_req_flit[n].addr);
    for (int l = 0; l < LANES; l++) begin
      lane_flit[l]   = '0;
      lane_resend[l] = 1'b0;
      lane_far[l]    = 1'b0;
      for (int n = 0; n < NUM_RN; n++) begin
        if (lane_gnt[l][lane_high[l]][n]) begin
          lane_flit[l]   = lane_flit[l] | i_req_flit[n];
          lane_resend[l] = lane_resend[l] | resend[n];
          lane_far[l]    = lane_far[l] | far[n];
        end
      end
    end
    reject_legal = 1'b0;
    reject_addr  = '0;
    for (int n = 0; n < NUM_RN; n++) begin
      if (reject_gnt[n]) begin
        reject_legal = reject_legal | legal[n];
        reject_addr  = reject_addr | i_req_flit[n].addr;
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_alloc[l].req      = lane_flit[l];
      lane_alloc[l].port     = lane_port[l];
      lane_alloc[l].high     = lane_high[l];
      lane_alloc[l].credited = lane_resend[l];
      lane_alloc[l].far_exec = lane_far[l];
    end
    reject_err.count = ERR_CNT_W'(1);
    reject_err.kind  = reject_legal ? EVT_ERR_NO_PCRD : EVT_ERR_BAD_REQ;
    reject_err.port  = (RN_W + 1)'(reject_idx);
    reject_err.addr  = reject_addr;
  end

  // Each lane of the allocation register has a gate of its own, open while a
  // usable head waits on the lane, which covers every pick. The pick and its
  // flit select come late through the budgets, so they meet no load mux. A
  // mux on this condition left the register 2.4 ps short, and one on the
  // pick, which enables some 170 flops per lane, the request ready 32.9 ps.
  logic [LANES-1:0] lane_want;

  always_comb begin
    for (int l = 0; l < LANES; l++) lane_want[l] = (usable & in_lane[l]) != '0;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_alloc
    logic      alloc_gclk;
    kh_alloc_t alloc_r;

    kh_clkgate u_cg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (lane_want[l]),
        .i_test_en(1'b0),
        .o_gclk   (alloc_gclk)
    );

    always_ff @(posedge alloc_gclk) begin
      alloc_r <= lane_alloc[l];
    end

    assign o_alloc[l] = alloc_r;
  end

  always_ff @(posedge gclk) begin
    if (reject_fire) o_err <= reject_err;
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  assign o_busy  = (i_req_valid != '0) || (o_rsp_valid != '0) || (o_alloc_valid != '0) ||
                   owed_any[HIGH] || owed_any[LOW] || (reserved_r != '0) || token_r ||
                   (retry_r != '0) || (consume_r != '0);
  assign o_cg_en = (head != '0) || (o_rsp_valid != '0) || (o_alloc_valid != '0) ||
                   (alloc_prev_r != '0) || (freed_r != '0) || (i_free_cnt != free_prev_r) ||
                   (grant_fire != '0) || (token_nxt != token_r) || (retry_r != '0) ||
                   (consume_r != '0) || period_wrap || period_clear;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [CLASSES-1:0][CNT_W+RN_W-1:0] granted_sum;

  always_comb begin
    granted_sum = '0;
    for (int c = 0; c < CLASSES; c++) begin
      for (int n = 0; n < NUM_RN; n++) begin
        granted_sum[c] = granted_sum[c] + (CNT_W + RN_W)'(granted_r[n][c]);
      end
    end
  end

  a_reserved_matches_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (granted_sum[LOW] == (CNT_W + RN_W)'(reserved_r[LOW])) &&
    (granted_sum[HIGH] == (CNT_W + RN_W)'(reserved_r[HIGH])));
  // The spent credits counted from the output registers are those of the
  // spent-credit flags
  logic [CLASSES-1:0][1:0] spent_from_outputs;

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      spent_from_outputs[c] = 2'(reject_spent_r[c]);
      for (int l = 0; l < LANES; l++) begin
        spent_from_outputs[c] += 2'(o_alloc_valid[l] && o_alloc[l].credited &&
                                    (o_alloc[l].high == 1'(c)));
      end
    end
  end

  a_spent_from_outputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) spent_from_outputs == consumed_prev);
  logic [NUM_RN-1:0][CLASSES-1:0] credit_left_ref;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      for (int c = 0; c < CLASSES; c++) begin
        credit_left_ref[n][c] = granted_r[n][c] > OWED_W'(consume_r[n][c]);
      end
    end
  end

  a_credit_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_left == credit_left_ref)
  else $error("admission credit check differs from the count less the spent credit");
  a_reserved_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reserved_sum_r == (CNT_W + 1)'(reserved_r[LOW]) + (CNT_W + 1)'(reserved_r[HIGH]));
  a_claim_bases :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (claimed == SUM_W'(reserved_sum_r) + SUM_W'(fresh_inflight) - SUM_W'(reject_spent_r != '0)) &&
    (low_spare == SUM_W'(NUM_TRK) - SUM_W'(reserved_r[LOW]) - SUM_W'(fresh_inflight_low) +
                  SUM_W'(reject_spent_r[LOW])))
  else $error("admission claim bases differ from the reserved counts and the spent credit");
  // The budgets in full, as the plain sums of the counts and registers
  logic signed [SUM_W-1:0] unreserved;
  logic signed [SUM_W-1:0] claimable;
  logic signed [SUM_W-1:0] avail;
  logic signed [SUM_W-1:0] low_room;

  function automatic logic [BUD_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value <= 0) return '0;
    if (value >= SUM_W'((1 << BUD_W) - 1)) return '1;
    return BUD_W'(value);
  endfunction

  assign unreserved = SUM_W'(i_free_cnt) - SUM_W'(reserved_sum_r) - SUM_W'(fresh_inflight) +
                      SUM_W'(reject_spent_r != '0);
  assign claimable  = unreserved + SUM_W'(i_closing_cnt);
  assign avail      = SUM_W'(i_free_cnt) - SUM_W'(inflight);
  assign low_room   = SUM_W'(NUM_TRK) - SUM_W'(i_cfg.high_reserve) - SUM_W'(i_low_cnt) -
                      SUM_W'(reserved_r[LOW]) - SUM_W'(fresh_inflight_low) +
                      SUM_W'(reject_spent_r[LOW]);

  a_budget_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (budget_init == saturate(unreserved)) && (grant_init == saturate(claimable)) &&
    (avail_init == saturate(avail)) && (cap_init == saturate(low_room)))
  else $error("admission budget differs from the saturated sum");
  a_reserved_backed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) claimable >= 0);
  a_fresh_beyond_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (alloc_take & ~resend) != '0 |-> unreserved > 0);
  a_ready_needs_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_req_ready & ~head) == '0);
  a_one_rsp_per_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((grant_here & retry) == '0) && ((grant_here & reject_gnt) == '0) &&
    ((retry & reject_gnt) == '0));
  a_one_alloc_per_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((alloc_take & (retry | reject_gnt)) == '0));
  logic [LANES-1:0][CLASSES-1:0][NUM_RN-1:0] lane_cand;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int c = 0; c < CLASSES; c++) begin
        lane_cand[l][c] = usable & in_lane[l] & in_class[c] &
                          ((resend & {NUM_RN{resend_room[l]}}) |
                           (~resend & {NUM_RN{fresh_ok[l][c]}}));
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    for (genvar c = 0; c < CLASSES; c++) begin : g_class_check
      a_lane_pick :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        $onehot0(lane_gnt[l][c]) && ((lane_gnt[l][c] & ~lane_cand[l][c]) == '0) &&
        (lane_any[l][c] == (lane_cand[l][c] != '0)) &&
        (lane_any[l][c] == (lane_gnt[l][c] != '0)));
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_next_check
    for (genvar c = 0; c < CLASSES; c++) begin : g_class_next_check
      a_lane_next :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_advance[l][c] |-> lane_way_mask[l][c][lane_way[l][c]] == below_any(lane_gnt[l][c]));
    end
  end

  a_reject_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reject_fire |-> reject_way_mask[grant_fire] == below_any(reject_gnt));
  a_reject_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(reject_gnt));
  a_reject_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((reject_gnt & ~reject_cand) == '0) && (reject_fire == (reject_gnt != '0)));
  a_resend_not_retried :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (retry & resend) == '0);
  a_alloc_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_alloc_valid[0] || !kh_is_lane1(
      o_alloc[0].req.opcode
  )) && (!o_alloc_valid[1] || kh_is_lane1(
      o_alloc[1].req.opcode
  )));
  a_disabled_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |-> (o_req_ready == '0));

  for (genvar n = 0; n < NUM_RN; n++) begin : g_check
    a_req_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_req_valid[n] && !o_req_ready[n]) |=> (i_req_valid[n] && $stable(
        i_req_flit[n]
    )));
    a_rsp_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rsp_valid[n] && !i_rsp_ready[n]) |=> (o_rsp_valid[n] && $stable(
        o_rsp_flit[n]
    )));
    a_owed_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (owed_r[n][LOW] != '1) && (owed_r[n][HIGH] != '1));
  end

  // Gated registers hold while the enable is low. The allocation register
  // matters only when a pick loads it.
  a_cg_hold_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((owed_nxt != owed_r) || (granted_nxt != granted_r) || (reserved_nxt != reserved_r) ||
     (reserved_sum_nxt != reserved_sum_r) || (reject_spent_nxt != reject_spent_r) ||
     (claimed_base_nxt != claimed_base_r) || (low_spare_base_nxt != low_spare_base_r) ||
     (consume_nxt != consume_r) || (retry_nxt != retry_r)) |-> o_cg_en)
  else $error("admission credit counters change with the clock enable low");
  a_cg_hold_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((token_nxt != token_r) || (period_cnt_nxt != period_cnt_r) ||
     (i_free_cnt != free_prev_r) || (inflight != alloc_prev_r) || (freed_nxt != freed_r)) |->
    o_cg_en)
  else $error("admission low-class token state changes with the clock enable low");
  a_alloc_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lane_pick & ~lane_want) == '0);

  // Loads exactly while a head waits. Case equality, because a lane is
  // unknown until its first head.
  for (genvar l = 0; l < LANES; l++) begin : g_alloc_check
    a_cg_hold_alloc :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      1'b1 |=> o_alloc[l] === $past(lane_want[l] ? lane_alloc[l] : o_alloc[l]))
    else $error("admission allocation register does not follow its lane's heads");
  end
  a_cg_hold_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lane_pick != o_alloc_valid) || (reject_fire != o_err_valid) ||
     (reject_fire && (reject_err != o_err))) |-> o_cg_en)
  else $error("admission outputs change with the clock enable low");
  a_cg_hold_arb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((lane_advance != '0) || (grant_fire != '0) || reject_fire) |-> o_cg_en)
  else $error("admission arbiter pointers move with the clock enable low");
  a_cg_hold_rsp_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((rsp_push != '0) || (rsp_pop != '0)) |-> o_cg_en)
  else $error("admission response FIFOs change with the clock enable low");
`endif

endmodule
