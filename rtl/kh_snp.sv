// =============================================================================
// kh_snp.sv  Snoop multicast, response collection and completion
// =============================================================================

module kh_snp
  import kh_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_RNF-1:0] i_pending,

    input  logic        i_req_valid,
    input  kh_snp_req_t i_req,
    output logic        o_req_ready,

    output logic         [NUM_RNF-1:0] o_snp_valid,
    output kh_snp_flit_t [NUM_RNF-1:0] o_snp_flit,
    input  logic         [NUM_RNF-1:0] i_snp_ready,

    input logic         [NUM_RN-1:0] i_rsp_valid,
    input kh_rsp_flit_t [NUM_RN-1:0] i_rsp_flit,

    input logic        i_dat_evt_valid,
    input kh_dat_evt_t i_dat_evt,

    output logic         o_done_valid,
    output kh_snp_done_t o_done,

    output logic [NUM_RNF-1:0] o_outstanding,
    output logic               o_busy,
    output logic               o_cg_en,

    output logic        o_err_valid,
    output kh_err_evt_t o_err
);

  // Queue entry is {ctx, line, opcode, forward port, forward TxnID}
  localparam int OP_W = $bits(kh_snp_op_e);
  localparam int ENTRY_W = CTX_W + LINE_ADDR_W + OP_W + RN_W + TXN_ID_W;
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // Response sources per context: the RN-F RSP ports, then the data event
  localparam int SRC = NUM_RNF + 1;
  localparam int SRC_DAT = NUM_RNF;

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
  // Group state
  // ---------------------------------------------------------------------------

  // A target is queued until its flit leaves, then waiting until it answers
  logic         [NUM_CTX-1:0]              active_r;
  logic         [NUM_CTX-1:0]              active_nxt;
  logic         [NUM_CTX-1:0][NUM_RNF-1:0] queued_r;
  logic         [NUM_CTX-1:0][NUM_RNF-1:0] queued_nxt;
  logic         [NUM_CTX-1:0][NUM_RNF-1:0] waiting_r;
  logic         [NUM_CTX-1:0][NUM_RNF-1:0] waiting_nxt;

  // First data beat of a group, waiting for its partner
  logic         [NUM_CTX-1:0]              half_r;
  logic         [NUM_CTX-1:0]              half_nxt;
  logic         [NUM_CTX-1:0][  RNF_W-1:0] half_node_r;
  logic         [NUM_CTX-1:0][ BEAT_W-1:0] half_beat_r;

  // Outcome so far
  logic         [NUM_CTX-1:0]              got_data_r;
  logic         [NUM_CTX-1:0]              got_data_nxt;
  logic         [NUM_CTX-1:0]              pass_dirty_r;
  logic         [NUM_CTX-1:0]              pass_dirty_nxt;
  logic         [NUM_CTX-1:0]              kept_copy_r;
  logic         [NUM_CTX-1:0]              kept_copy_nxt;
  logic         [NUM_CTX-1:0]              fwded_r;
  logic         [NUM_CTX-1:0]              fwded_nxt;
  kh_resp_err_e [NUM_CTX-1:0]              resp_err_r;
  kh_resp_err_e [NUM_CTX-1:0]              resp_err_nxt;

  // ---------------------------------------------------------------------------
  // Request acceptance
  // ---------------------------------------------------------------------------

  logic         [NUM_RNF-1:0]              req_targets;
  logic         [NUM_RNF-1:0]              queue_full;
  logic                                    req_accept;
  logic         [NUM_CTX-1:0]              req_hit;

  // Ready looks at the queues alone, not at the request's targets, so the
  // tracker's grant never waits on its own payload. A full queue of one node
  // then holds back snoops to the others as well.
  //
  // Targets are not masked with the connected set. Every target was counted
  // by a lookup or a victim while its node was connected, and the node stays
  // in DRAIN until the snoop has been answered, because the tracker reports
  // it as pending until it arrives here.
  assign req_targets = i_req.targets;
  assign o_req_ready = i_rst_n && (queue_full == '0);
  assign req_accept  = i_req_valid && o_req_ready;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      req_hit[c] = req_accept && (i_req.ctx == CTX_W'(c));
    end
  end

  // ---------------------------------------------------------------------------
  // Target queues
  // ---------------------------------------------------------------------------

  // An entry is freed when its flit leaves, which waits only for the node's SNP
  // credit, so shallow queues cannot deadlock a full tracker.

  logic       [NUM_RNF-1:0]              queue_push;
  logic       [NUM_RNF-1:0]              queue_pop;
  logic       [NUM_RNF-1:0]              queue_empty;
  logic       [NUM_RNF-1:0][ENTRY_W-1:0] queue_head;
  // Occupancy is not needed, the full and empty flags are enough
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NUM_RNF-1:0][COUNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  kh_ctx_t    [NUM_RNF-1:0]              head_ctx;
  kh_line_t   [NUM_RNF-1:0]              head_line;
  kh_snp_op_e [NUM_RNF-1:0]              head_op;
  logic       [NUM_RNF-1:0][   RN_W-1:0] head_fwd_port;
  kh_txn_id_t [NUM_RNF-1:0]              head_fwd_txn_id;

  for (genvar n = 0; n < NUM_RNF; n++) begin : g_target
    assign queue_push[n] = req_accept && req_targets[n];
    assign queue_pop[n]  = o_snp_valid[n] && i_snp_ready[n];

    kh_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (gclk),
        .i_rst_n(i_rst_n),
        .i_push (queue_push[n]),
        .i_data ({i_req.ctx, i_req.line, i_req.opcode, i_req.fwd_port, i_req.fwd_txn_id}),
        .i_pop  (queue_pop[n]),
        .o_data (queue_head[n]),
        .o_empty(queue_empty[n]),
        .o_full (queue_full[n]),
        .o_count(queue_count[n])
    );

    assign {head_ctx[n], head_line[n], head_op[n], head_fwd_port[n], head_fwd_txn_id[n]} =
        queue_head[n];

    // Forward fields are zero on every other snoop
    assign o_snp_valid[n] = !queue_empty[n];
    assign o_snp_flit[n] = '{
            src_id: NODE_HN,
            txn_id: TXN_ID_W'(head_ctx[n]),
            opcode: head_op[n],
            addr: head_line[n],
            fwd_nid: kh_is_fwd_snoop(head_op[n]) ? kh_node_id_t'(head_fwd_port[n]) : '0,
            fwd_txn_id: kh_is_fwd_snoop(head_op[n]) ? head_fwd_txn_id[n] : '0
        };

    assign o_outstanding[n] = i_pending[n] || !queue_empty[n] ||
                              (node_column(waiting_r, RNF_W'(n)) != '0);
  end

  function automatic logic [NUM_CTX-1:0] node_column(input logic [NUM_CTX-1:0][NUM_RNF-1:0] bits,
                                                     input logic [RNF_W-1:0] node);
    for (int c = 0; c < NUM_CTX; c++) node_column[c] = bits[c][node];
  endfunction

  logic [NUM_CTX-1:0][NUM_RNF-1:0] pop_hit;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int n = 0; n < NUM_RNF; n++) begin
        pop_hit[c][n] = queue_pop[n] && (head_ctx[n] == CTX_W'(c));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Snoop responses on RSP
  // ---------------------------------------------------------------------------

  logic [ NUM_RN-1:0]              rsp_snoop;
  logic [NUM_CTX-1:0][NUM_RNF-1:0] rsp_take;
  logic [NUM_RNF-1:0]              rsp_known;
  logic [ NUM_RN-1:0]              rsp_stray;

  always_comb begin
    for (int n = 0; n < NUM_RN; n++) begin
      rsp_snoop[n] = i_rsp_valid[n] &&
          (i_rsp_flit[n].opcode inside {RSP_SNP_RESP, RSP_SNP_RESP_FWDED});
    end

    rsp_known = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int n = 0; n < NUM_RNF; n++) begin
        rsp_take[c][n] = rsp_snoop[n] && waiting_r[c][n] && (i_rsp_flit[n].txn_id == TXN_ID_W'(c));
        rsp_known[n] |= rsp_take[c][n];
      end
    end

    // RN-I ports are never snooped, so every snoop response from them is stray
    rsp_stray = rsp_snoop;
    for (int n = 0; n < NUM_RNF; n++) rsp_stray[n] = rsp_snoop[n] && !rsp_known[n];
  end

  // ---------------------------------------------------------------------------
  // Snoop data beats
  // ---------------------------------------------------------------------------

  logic               dat_snoop;
  logic               dat_from_rnf;
  logic [  RNF_W-1:0] dat_node;
  logic [NUM_CTX-1:0] dat_first;
  logic [NUM_CTX-1:0] dat_second;
  logic [NUM_CTX-1:0] dat_take;
  logic               dat_stray;

  assign dat_snoop = i_dat_evt_valid &&
      (i_dat_evt.opcode inside {DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED});
  assign dat_from_rnf = (i_dat_evt.port < RN_W'(NUM_RNF));
  assign dat_node = i_dat_evt.port[RNF_W-1:0];

  // A second beat must come from the same node with the other DataID
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic match;
      match = dat_snoop && dat_from_rnf && waiting_r[c][dat_node] && (i_dat_evt.ctx == CTX_W'(c));
      dat_first[c] = match && !half_r[c];
      dat_second[c] = match && half_r[c] && (half_node_r[c] == dat_node) &&
          (half_beat_r[c] != i_dat_evt.data_id);
    end
    dat_take  = dat_first | dat_second;
    dat_stray = dat_snoop && (dat_take == '0);
  end

  // ---------------------------------------------------------------------------
  // Outcome merge
  // ---------------------------------------------------------------------------

  // Attributes of each source this cycle
  logic [SRC-1:0] src_kept;
  logic [SRC-1:0] src_dirty;
  logic [SRC-1:0] src_fwded;
  logic [SRC-1:0] src_err_hi;
  logic [SRC-1:0] src_err_lo;

  always_comb begin
    for (int n = 0; n < NUM_RNF; n++) begin
      src_kept[n]   = (i_rsp_flit[n].resp.state != CS_I);
      src_dirty[n]  = i_rsp_flit[n].resp.pass_dirty;
      src_fwded[n]  = (i_rsp_flit[n].opcode == RSP_SNP_RESP_FWDED);
      src_err_hi[n] = i_rsp_flit[n].resp_err[1];
      src_err_lo[n] = i_rsp_flit[n].resp_err[0];
    end
    src_kept[SRC_DAT]   = (i_dat_evt.resp.state != CS_I);
    src_dirty[SRC_DAT]  = i_dat_evt.resp.pass_dirty;
    src_fwded[SRC_DAT]  = (i_dat_evt.opcode == DAT_SNP_RESP_DATA_FWDED);
    src_err_hi[SRC_DAT] = i_dat_evt.resp_err[1];
    src_err_lo[SRC_DAT] = i_dat_evt.resp_err[0];
  end

  // Worst RespErr is the numeric maximum, taken bitwise to stay shallow
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [SRC-1:0] take;
      logic           err_hi;
      logic           err_lo_hi;
      logic           err_lo;
      take = {dat_take[c], rsp_take[c]};

      err_hi = resp_err_r[c][1] || ((take & src_err_hi) != '0);
      err_lo_hi = (resp_err_r[c][1] && resp_err_r[c][0]) ||
          ((take & src_err_hi & src_err_lo) != '0);
      err_lo = resp_err_r[c][0] || ((take & src_err_lo) != '0);

      if (req_hit[c]) begin
        got_data_nxt[c]   = 1'b0;
        pass_dirty_nxt[c] = 1'b0;
        kept_copy_nxt[c]  = 1'b0;
        fwded_nxt[c]      = 1'b0;
        resp_err_nxt[c]   = ERR_OK;
      end else begin
        got_data_nxt[c]   = got_data_r[c] || dat_second[c];
        pass_dirty_nxt[c] = pass_dirty_r[c] || ((take & src_dirty) != '0);
        kept_copy_nxt[c]  = kept_copy_r[c] || ((take & src_kept) != '0);
        fwded_nxt[c]      = fwded_r[c] || ((take & src_fwded) != '0);
        resp_err_nxt[c]   = kh_resp_err_e'({err_hi, err_hi ? err_lo_hi : err_lo});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------

  logic         [NUM_CTX-1:0] finished;
  logic         [NUM_CTX-1:0] finished_r;
  logic         [NUM_CTX-1:0] done_gnt;
  kh_ctx_t                    done_idx;
  logic                       done_valid_r;
  logic                       done_valid_nxt;
  kh_snp_done_t               done_r;
  kh_snp_done_t               done_nxt;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      finished[c] = active_r[c] && (queued_r[c] == '0) && (waiting_r[c] == '0);
    end
  end

  // A finished group is registered before the pick, which keeps the group
  // state off the arbiter's pointer. The group picked in a cycle is left out
  // of the register, because its state clears only at the end of that cycle.
  always_ff @(posedge gclk) begin
    if (!i_rst_n) finished_r <= '0;
    else finished_r <= finished & ~done_gnt;
  end

  // Finished groups stay pending here until picked, so none is lost
  kh_rr_arb #(
      .N(NUM_CTX)
  ) u_done_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (finished_r),
      .i_advance(1'b1),
      .o_gnt    (done_gnt),
      .o_gnt_idx(done_idx)
  );

  always_comb begin
    logic [1:0] resp_err;
    done_nxt = '0;
    resp_err = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      done_nxt.got_data |= done_gnt[c] && got_data_r[c];
      done_nxt.pass_dirty |= done_gnt[c] && pass_dirty_r[c];
      done_nxt.kept_copy |= done_gnt[c] && kept_copy_r[c];
      done_nxt.fwded |= done_gnt[c] && fwded_r[c];
      resp_err |= resp_err_r[c] & {2{done_gnt[c]}};
    end
    done_nxt.ctx      = done_idx;
    done_nxt.resp_err = kh_resp_err_e'(resp_err);
  end

  assign done_valid_nxt = (finished_r != '0);

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else begin
      done_valid_r <= done_valid_nxt;
    end
  end

  always_ff @(posedge gclk) begin
    if (done_valid_nxt) done_r <= done_nxt;
  end

  assign o_done_valid = done_valid_r;
  assign o_done       = done_r;

  // ---------------------------------------------------------------------------
  // Group state update
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      active_nxt[c]  = (active_r[c] && !done_gnt[c]) || req_hit[c];
      queued_nxt[c]  = req_hit[c] ? req_targets : (queued_r[c] & ~pop_hit[c]);
      waiting_nxt[c] = (waiting_r[c] & ~rsp_take[c]) | pop_hit[c];
      if (dat_second[c]) waiting_nxt[c][dat_node] = 1'b0;

      half_nxt[c] = half_r[c];
      if (req_hit[c] || dat_second[c]) half_nxt[c] = 1'b0;
      else if (dat_first[c]) half_nxt[c] = 1'b1;
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      queued_r  <= '0;
      waiting_r <= '0;
      half_r    <= '0;
    end else begin
      active_r  <= active_nxt;
      queued_r  <= queued_nxt;
      waiting_r <= waiting_nxt;
      half_r    <= half_nxt;
    end
  end

  always_ff @(posedge gclk) begin
    got_data_r   <= got_data_nxt;
    pass_dirty_r <= pass_dirty_nxt;
    kept_copy_r  <= kept_copy_nxt;
    fwded_r      <= fwded_nxt;
    resp_err_r   <= resp_err_nxt;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (dat_first[c]) begin
        half_node_r[c] <= dat_node;
        half_beat_r[c] <= i_dat_evt.data_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stray responses
  // ---------------------------------------------------------------------------

  // Slot n holds stray responses of port n, slot NUM_RN + n its stray data.
  // A stray that finds its slot held adds to the slot's count.
  localparam int SLOTS = 2 * NUM_RN;
  localparam int STRAY_W = $clog2(SLOTS);

  logic        [    SLOTS-1:0] stray_new;
  logic        [    SLOTS-1:0] stray_pend_r;
  logic        [ERR_CNT_W-1:0] stray_cnt_r  [SLOTS];
  logic        [    SLOTS-1:0] err_gnt;
  logic        [  STRAY_W-1:0] err_idx;
  logic                        err_valid_r;
  kh_err_evt_t                 err_r;

  always_comb begin
    stray_new = {NUM_RN'(0), rsp_stray};
    for (int n = 0; n < NUM_RN; n++) begin
      if (dat_stray && (i_dat_evt.port == RN_W'(n))) stray_new[NUM_RN+n] = 1'b1;
    end
  end

  kh_rr_arb #(
      .N(SLOTS)
  ) u_err_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (stray_pend_r),
      .i_advance(1'b1),
      .o_gnt    (err_gnt),
      .o_gnt_idx(err_idx)
  );

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      stray_pend_r <= '0;
      err_valid_r  <= 1'b0;
      for (int s = 0; s < SLOTS; s++) stray_cnt_r[s] <= '0;
    end else begin
      stray_pend_r <= (stray_pend_r & ~err_gnt) | stray_new;
      for (int s = 0; s < SLOTS; s++) begin
        if (err_gnt[s]) stray_cnt_r[s] <= ERR_CNT_W'(stray_new[s]);
        else if (stray_new[s]) stray_cnt_r[s] <= stray_cnt_r[s] + 1'b1;
      end
      err_valid_r <= (stray_pend_r != '0);
    end
  end

  logic [ERR_CNT_W-1:0] err_count;

  always_comb begin
    err_count = '0;
    for (int s = 0; s < SLOTS; s++) err_count = err_count | (err_gnt[s] ? stray_cnt_r[s] : '0);
  end

  // A stray carries no line, so its address is zero by definition
  always_ff @(posedge gclk) begin
    if (stray_pend_r != '0) begin
      err_r.count <= err_count;
      err_r.kind  <= (int'(err_idx) >= NUM_RN) ? EVT_ERR_STRAY_DAT : EVT_ERR_STRAY_RSP;
      err_r.port  <= (RN_W + 1)'(int'(err_idx) % NUM_RN);
      err_r.addr  <= '0;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  assign o_busy      = (active_r != '0) || done_valid_r || err_valid_r || (stray_pend_r != '0) ||
                       (finished_r != '0);
  assign o_cg_en     = o_busy || i_req_valid || (rsp_snoop != '0) || dat_snoop;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar s = 0; s < SLOTS; s++) begin : g_stray_check
    a_stray_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stray_pend_r[s] |-> (stray_cnt_r[s] <= ERR_CNT_W'(SLOTS)));
  end

  // Groups opened at the request port and closed at the done port
  logic [NUM_CTX-1:0] open_r;
  logic [NUM_CTX-1:0] done_hit;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      done_hit[c] = o_done_valid && (o_done.ctx == CTX_W'(c));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= '0;
    else open_r <= (open_r & ~done_hit) | req_hit;
  end

  default clocking cb @(posedge i_clk);
  endclocking

  logic req_stalled;
  assign req_stalled = i_req_valid && !o_req_ready;

  a_req_hold :
  assert property (disable iff (!i_rst_n) req_stalled |=> i_req_valid && $stable(i_req));

  a_req_ctx_range :
  assert property (disable iff (!i_rst_n) req_accept |-> (req_hit != '0));

  // A forward goes to the single owner, never back to the requester
  a_fwd_one_owner :
  assert property (disable iff (!i_rst_n)
    (req_accept && kh_is_fwd_snoop(i_req.opcode)) |-> $onehot0(i_req.targets) &&
    ((int'(i_req.fwd_port) >= NUM_RNF) || !i_req.targets[i_req.fwd_port[RNF_W-1:0]]));

  a_one_group :
  assert property (disable iff (!i_rst_n) req_accept |-> ((req_hit & open_r & ~done_hit) == '0));

  a_done_once :
  assert property (disable iff (!i_rst_n) o_done_valid |-> ((done_hit & open_r) != '0));

  a_done_state :
  assert property (disable iff (!i_rst_n) (active_r & ~open_r) == '0);

  // A net sampled a cycle late ($past, $stable or the left side of |=>) is
  // declared outside the generate loop. Verilator takes the past value of a
  // net declared inside it from the loop's first copy.
  logic [NUM_RNF-1:0] snp_stalled;

  assign snp_stalled = o_snp_valid & ~i_snp_ready;

  for (genvar n = 0; n < NUM_RNF; n++) begin : g_assert_target
    logic queued_any;
    assign queued_any = (node_column(queued_r, RNF_W'(n)) != '0);

    a_snp_hold :
    assert property (disable iff (!i_rst_n)
      snp_stalled[n] |=> o_snp_valid[n] && $stable(o_snp_flit[n]));

    a_push_room :
    assert property (disable iff (!i_rst_n) queue_push[n] |-> !queue_full[n]);

    a_queue_mirror :
    assert property (disable iff (!i_rst_n) queued_any == !queue_empty[n]);

    a_pop_queued :
    assert property (disable iff (!i_rst_n) queue_pop[n] |-> queued_r[head_ctx[n]][n]);
  end

  // A target that is both queued and waiting could be answered twice
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_assert_ctx
    a_no_underflow :
    assert property (disable iff (!i_rst_n) (queued_r[c] & waiting_r[c]) == '0);

    a_bits_in_group :
    assert property (disable iff (!i_rst_n)
      !active_r[c] |-> (queued_r[c] == '0) && (waiting_r[c] == '0));

    a_done_reported :
    assert property (disable iff (!i_rst_n) finished[c] |-> ##[0:NUM_CTX] done_gnt[c]);
  end

  // Gated registers hold while the enable is low
  a_cg_hold_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((queue_push != '0) || (queue_pop != '0)) |-> o_cg_en)
  else $error("snoop unit target queue moves with its clock enable low");

  a_cg_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ({active_nxt, queued_nxt, waiting_nxt, half_nxt} != {active_r, queued_r, waiting_r, half_r})
      |-> o_cg_en)
  else $error("snoop unit group state changes with its clock enable low");

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_cg_ctx
    a_cg_hold_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ({got_data_nxt[c], pass_dirty_nxt[c], kept_copy_nxt[c], fwded_nxt[c], resp_err_nxt[c]} !=
       {got_data_r[c], pass_dirty_r[c], kept_copy_r[c], fwded_r[c], resp_err_r[c]}) |-> o_cg_en)
    else $error("snoop unit outcome of context %0d changes with its clock enable low", c);

    a_cg_hold_half :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (dat_first[c] && ({dat_node, i_dat_evt.data_id} != {half_node_r[c], half_beat_r[c]}))
        |-> o_cg_en)
    else $error("snoop unit first beat of context %0d changes with its clock enable low", c);
  end

  a_cg_hold_finished :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((finished & ~done_gnt) != finished_r) |-> o_cg_en)
  else $error("snoop unit finished groups change with their clock enable low");

  // A pick loads the report and moves the completion arbiter
  a_cg_hold_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((done_valid_nxt != done_valid_r) || done_valid_nxt) |-> o_cg_en)
  else $error("snoop unit completion changes with its clock enable low");

  // A new stray or a grant moves the slots, the error arbiter and the report
  a_cg_hold_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((stray_new != '0) || (err_gnt != '0) || (stray_pend_r != '0) ||
     (err_valid_r != (stray_pend_r != '0))) |-> o_cg_en)
  else $error("snoop unit stray slots change with their clock enable low");
`endif

endmodule
