// =============================================================================
// kh_dbuf.sv  Line buffers with byte merge and poison
// =============================================================================

module kh_dbuf
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Allocation and release
    input  logic          i_alloc_valid,
    input  kh_buf_alloc_t i_alloc,
    output logic          o_alloc_gnt,
    input  logic          i_free_valid,
    input  kh_ctx_t       i_free_ctx,
    output logic          [NUM_RN-1:0] o_crd_take,
    output kh_crd_back_t               o_crd_back,

    // Data in
    input  logic         [ NUM_RN-1:0] i_dat_valid,
    input  kh_dat_flit_t [ NUM_RN-1:0] i_dat_flit,
    output logic         [ NUM_RN-1:0] o_dat_ready,
    input  logic         [NUM_SNF-1:0] i_mem_wr_valid,
    input  kh_dat_flit_t [NUM_SNF-1:0] i_mem_wr_flit,
    output logic         [NUM_SNF-1:0] o_mem_wr_ready,
    output logic                       o_dat_evt_valid,
    output kh_dat_evt_t                o_dat_evt,

    // Data out to the requesters, one egress FIFO per RN port
    input  logic                       i_send_valid,
    input  kh_buf_send_t               i_send,
    output logic                       o_send_ready,
    output logic          [NUM_RN-1:0] o_send_room,
    output logic          [NUM_RN-1:0] o_rn_dat_valid,
    output kh_dat_flit_t  [NUM_RN-1:0] o_rn_dat_flit,
    input  kh_dmt_count_t              i_rn_dat_count,

    // Data out to memory
    input  logic          [NUM_SNF-1:0] i_sn_rd_valid,
    input  kh_buf_sn_rd_t [NUM_SNF-1:0] i_sn_rd,
    output logic          [NUM_SNF-1:0] o_sn_rd_ready,
    output logic          [NUM_SNF-1:0] o_sn_dat_valid,
    output kh_dat_flit_t  [NUM_SNF-1:0] o_sn_dat_flit,
    input  logic          [NUM_SNF-1:0] i_sn_dat_ready,
    output logic                        o_sent_evt_valid,
    output kh_sent_evt_t                o_sent_evt,

    // Atomic unit: beat reads, data one cycle after the request is taken
    input  logic         i_amo_rd_valid,
    input  kh_buf_ref_t  i_amo_rd,
    output logic         o_amo_rd_ready,
    output logic         o_amo_rd_data_valid,
    output kh_buf_beat_t o_amo_rd_data,
    input  logic         i_amo_wr_valid,
    input  kh_buf_ref_t  i_amo_wr,
    input  kh_buf_beat_t i_amo_wr_data,
    output logic         o_amo_wr_ready,

    output logic                       o_busy,
    output logic        [    DBUF_W:0] o_used,
    output logic        [NUM_DBUF-1:0] o_cg_en,
    output logic                       o_cg_en_shared,
    output logic                       o_err_valid,
    output kh_err_evt_t                o_err
);

  localparam int ROWS = NUM_DBUF * BEATS;
  localparam int ROW_W = $clog2(ROWS);
  localparam int MAX_BUFS = 3;
  localparam int CNT_W = $clog2(NUM_DBUF + 1);
  localparam int NUM_SRC = NUM_RN + NUM_SNF + 1;
  localparam int SRC_AMO = NUM_SRC - 1;
  localparam int SRC_W = $clog2(NUM_SRC);
  localparam int CHUNK_BYTES = BE_W / POISON_W;

  // Byte source levels, higher wins. Memory data and clean snoop data share
  // the clean level, and only the two levels above it are written to memory.
  localparam int LEVEL_W = 2;
  localparam logic [LEVEL_W-1:0] LEVEL_EMPTY = 2'd0;
  localparam logic [LEVEL_W-1:0] LEVEL_CLEAN = 2'd1;
  localparam logic [LEVEL_W-1:0] LEVEL_DIRTY = 2'd2;
  localparam logic [LEVEL_W-1:0] LEVEL_REQUESTER = 2'd3;

  function automatic logic [NUM_DBUF-1:0] lowest(input logic [NUM_DBUF-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  function automatic logic [DBUF_W-1:0] index_of(input logic [NUM_DBUF-1:0] onehot);
    logic [DBUF_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_DBUF; i++) begin
      if (onehot[i]) index = index | DBUF_W'(i);
    end
    return index;
  endfunction

  function automatic logic [CNT_W-1:0] count_ones(input logic [NUM_DBUF-1:0] vec);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < NUM_DBUF; i++) count = count + CNT_W'(vec[i]);
    return count;
  endfunction

  function automatic logic ctx_in_range(input logic [TXN_ID_W-1:0] txn_id);
    return txn_id < TXN_ID_W'(NUM_CTX);
  endfunction

  // ---------------------------------------------------------------------------
  // Shared clock gate
  // ---------------------------------------------------------------------------

  logic shared_gclk;

  // Held open in reset for the synchronous reset of the gated registers
  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en_shared),
      .i_test_en(1'b0),
      .o_gclk   (shared_gclk)
  );

  // ---------------------------------------------------------------------------
  // Buffer map
  // ---------------------------------------------------------------------------

  // Each buffer holds its owner context and its place in the owner's set. A
  // context is found by compare, so no array is indexed by a context.
  logic        [NUM_DBUF-1:0] used_r;
  kh_ctx_t                    buf_ctx_r    [  NUM_DBUF];
  kh_buf_sel_e                buf_sel_r    [  NUM_DBUF];
  logic        [    RN_W-1:0] buf_port_r   [  NUM_DBUF];
  logic        [NUM_DBUF-1:0] alloc_mask_r;

  logic        [NUM_DBUF-1:0] pick         [  MAX_BUFS];
  logic        [NUM_DBUF-1:0] alloc_mask;
  logic        [NUM_DBUF-1:0] free_mask;
  logic        [NUM_DBUF-1:0] used_nxt;
  logic        [   CNT_W-1:0] free_count;
  logic        [         1:0] enough       [MAX_BUFS+1];
  logic                       alloc_ok;

  assign pick[0] = lowest(~used_r);
  assign pick[1] = lowest(~used_r & ~pick[0]);
  assign pick[2] = lowest(~used_r & ~pick[0] & ~pick[1]);

  assign free_count = count_ones(~used_r);
  assign alloc_ok = ctx_in_range(TXN_ID_W'(i_alloc.ctx)) && (i_alloc.count != '0);

  // All or nothing, granted in the cycle of the request. The free count of
  // the map is compared with every request size, and the request only
  // selects a flag. The grant and the freed context reach only the map,
  // credit and event registers.
  always_comb begin
    for (int c = 0; c <= MAX_BUFS; c++) begin
      enough[c][1] = int'(free_count) >= c;
      enough[c][0] = int'(free_count) >= c + DBUF_RESERVE;
    end
  end

  assign o_alloc_gnt = i_alloc_valid && alloc_ok && enough[i_alloc.count][i_alloc.use_reserve];

  // The buffers a grant takes are formed from the picks and the count ahead
  // of the grant, which then only qualifies them
  logic [NUM_DBUF-1:0] pick_take;

  always_comb begin
    pick_take = '0;
    for (int k = 0; k < MAX_BUFS; k++) begin
      if (k < int'(i_alloc.count)) pick_take |= pick[k];
    end
  end

  assign alloc_mask = o_alloc_gnt ? pick_take : '0;

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      free_mask[b] = i_free_valid && used_r[b] && (buf_ctx_r[b] == i_free_ctx);
    end
  end

  assign used_nxt = (used_r & ~free_mask) | alloc_mask;

  always_ff @(posedge shared_gclk) begin
    if (!i_rst_n) begin
      used_r       <= '0;
      alloc_mask_r <= '0;
    end else begin
      used_r       <= used_nxt;
      alloc_mask_r <= alloc_mask;
    end
  end

  // Owner, place and port load into the picked buffers on every request,
  // granted or not, so their enables come from the picks alone and the
  // request's fields are plain data. A buffer is read by owner only while it
  // is in use, and its port only in the cycle after its free, ahead of any
  // load, so a refused request leaves nothing that is read.
  logic [NUM_DBUF-1:0] pick_any;

  assign pick_any = pick[0] | pick[1] | pick[2];

  always_ff @(posedge shared_gclk) begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      if (i_alloc_valid && pick_any[b]) begin
        buf_ctx_r[b]  <= i_alloc.ctx;
        buf_sel_r[b]  <= kh_buf_sel_e'({pick[2][b], pick[1][b]});
        buf_port_r[b] <= i_alloc.port;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held DAT credits
  // ---------------------------------------------------------------------------

  // A granted send allocation takes BEATS of its requester's DAT credits.
  // They are owed by the flow's InitialData buffer, the one every send reads,
  // and each beat pushed from it to the requester's egress pays one. The free
  // is registered first, so the leftover is read from flops in the next cycle
  // and handed back one cycle after that, while the freed buffers still hold
  // their port and count.
  logic                                  free_valid_r;
  logic                                  back_valid_r;
  logic [  NUM_DBUF-1:0]                 free_mask_r;
  logic [  NUM_DBUF-1:0][CRD_BACK_W-1:0] owed_r;
  logic [  NUM_DBUF-1:0][CRD_BACK_W-1:0] owed_nxt;
  logic [  NUM_DBUF-1:0]                 owed_load;
  logic [  NUM_DBUF-1:0]                 owed_paid;
  logic [  NUM_DBUF-1:0]                 owed_clear;
  logic [    NUM_RN-1:0]                 take_nxt;
  logic [    NUM_RN-1:0]                 take_r;
  logic [  NUM_DBUF-1:0]                 back_hit;
  logic [CRD_BACK_W-1:0]                 back_count;
  logic [      RN_W-1:0]                 back_port;
  kh_crd_back_t                          back_nxt;
  kh_crd_back_t                          back_r;
  logic                                  rn_push;
  logic [    DBUF_W-1:0]                 rn_push_buf;

  always_ff @(posedge shared_gclk) begin
    if (!i_rst_n) begin
      free_valid_r <= 1'b0;
      back_valid_r <= 1'b0;
    end else begin
      free_valid_r <= i_free_valid;
      back_valid_r <= free_valid_r;
    end
  end

  always_ff @(posedge shared_gclk) begin
    if (i_free_valid) free_mask_r <= free_mask;
  end

  // Take pulse
  always_comb begin
    take_nxt = '0;
    for (int p = 0; p < NUM_RN; p++) begin
      take_nxt[p] = o_alloc_gnt && i_alloc.send && (i_alloc.port == RN_W'(p));
    end
  end

  // Owed beats per buffer. The count of a granted send is loaded in the
  // cycle after the grant, from the take pulse and the lowest buffer of the
  // registered set, which is the InitialData buffer, to keep the grant off
  // the counts. No beat can leave the buffer by then, and a free of its
  // context clears the count one cycle later still.
  logic [NUM_DBUF-1:0] alloc_first;

  assign alloc_first = lowest(alloc_mask_r);

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      owed_load[b]  = (take_r != '0) && alloc_first[b];
      owed_paid[b]  = rn_push && (rn_push_buf == DBUF_W'(b));
      owed_clear[b] = free_valid_r && free_mask_r[b];
      owed_nxt[b]   = owed_r[b];
      if (owed_clear[b]) owed_nxt[b] = '0;
      if (owed_paid[b]) owed_nxt[b] = owed_r[b] - CRD_BACK_W'(1);
      if (owed_load[b]) owed_nxt[b] = CRD_BACK_W'(BEATS);
    end
  end

  // Only the InitialData buffer owes, so at most one freed buffer is selected
  always_comb begin
    back_count = '0;
    back_port  = '0;
    for (int b = 0; b < NUM_DBUF; b++) begin
      back_hit[b] = owed_clear[b] && (owed_r[b] != '0);
      back_count  = back_count | (owed_r[b] & {CRD_BACK_W{back_hit[b]}});
      back_port   = back_port | (buf_port_r[b] & {RN_W{back_hit[b]}});
    end
    back_nxt = '0;
    for (int p = 0; p < NUM_RN; p++) begin
      if (back_port == RN_W'(p)) back_nxt[p] = back_count;
    end
  end

  always_ff @(posedge shared_gclk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      take_r <= '0;
      back_r <= '0;
    end else begin
      owed_r <= owed_nxt;
      take_r <= take_nxt;
      back_r <= back_nxt;
    end
  end

  assign o_crd_take = take_r;
  assign o_crd_back = back_r;

  // ---------------------------------------------------------------------------
  // Write ingress
  // ---------------------------------------------------------------------------

  logic         [NUM_SRC-1:0] src_valid;
  logic         [NUM_SRC-1:0] src_gnt;
  logic         [  SRC_W-1:0] src_pick;
  kh_dat_flit_t               src_flit;
  kh_dat_flit_t               amo_flit;

  assign src_valid = {i_amo_wr_valid, i_mem_wr_valid, i_dat_valid};

  // NewData is written whole, with the poison the atomic unit gives
  always_comb begin
    amo_flit         = '0;
    amo_flit.opcode  = DAT_NCB_WR_DATA;
    amo_flit.txn_id  = kh_txn_id_t'(i_amo_wr.ctx);
    amo_flit.data_id = i_amo_wr.beat;
    amo_flit.be      = '1;
    amo_flit.data    = i_amo_wr_data.data;
    amo_flit.poison  = i_amo_wr_data.poison;
  end

  kh_rr_arb #(
      .N(NUM_SRC)
  ) u_wr_arb (
      .i_clk    (shared_gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (src_valid),
      .i_advance(1'b1),
      .o_gnt    (src_gnt),
      .o_gnt_idx(src_pick)
  );

  // The write pipeline never stalls, so a grant is a transfer
  assign o_dat_ready    = src_gnt[NUM_RN-1:0];
  assign o_mem_wr_ready = src_gnt[SRC_AMO-1:NUM_RN];
  assign o_amo_wr_ready = src_gnt[SRC_AMO];

  always_comb begin
    src_flit = '0;
    for (int n = 0; n < NUM_RN; n++) begin
      if (src_gnt[n]) src_flit = i_dat_flit[n];
    end
    for (int p = 0; p < NUM_SNF; p++) begin
      if (src_gnt[NUM_RN+p]) src_flit = i_mem_wr_flit[p];
    end
    if (src_gnt[SRC_AMO]) src_flit = amo_flit;
  end

  // The beat's context is compared with every buffer's owner here, a stage
  // ahead of the merge
  logic [NUM_DBUF-1:0] src_ctx_match;
  logic                src_three;

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      src_ctx_match[b] = used_r[b] && ctx_in_range(src_flit.txn_id) &&
          (buf_ctx_r[b] == src_flit.txn_id[CTX_W-1:0]);
    end
  end

  // A context frees all its buffers at once, so a third buffer seen here is
  // still held at the merge unless the beat has become a stray
  always_comb begin
    src_three = 1'b0;
    for (int b = 0; b < NUM_DBUF; b++) begin
      src_three = src_three || (src_ctx_match[b] && (buf_sel_r[b] == BUF_SEL_NEW));
    end
  end

  // The beat's level and place are decoded from the one-hot grant and the
  // flit here, so the merge stage reads them from flops. Only requester write
  // data of a context with three buffers waits for the match there.
  logic               src_is_amo;
  logic               src_is_mem;
  logic [LEVEL_W-1:0] src_snoop_level;
  logic [LEVEL_W-1:0] src_level;
  kh_buf_sel_e        src_sel;
  logic               src_txn;

  assign src_is_amo = src_gnt[SRC_AMO];
  assign src_is_mem = |src_gnt[SRC_AMO-1:NUM_RN];

  // Snoop data counts as new data only when passed dirty
  assign src_snoop_level = src_flit.resp.pass_dirty ? LEVEL_DIRTY : LEVEL_CLEAN;

  always_comb begin
    if (src_is_amo) begin
      src_level = LEVEL_REQUESTER;
    end else if (src_is_mem) begin
      src_level = LEVEL_CLEAN;
    end else begin
      unique case (src_flit.opcode)
        DAT_CB_WR_DATA, DAT_NCB_WR_DATA:            src_level = LEVEL_REQUESTER;
        DAT_SNP_RESP_DATA, DAT_SNP_RESP_DATA_FWDED: src_level = src_snoop_level;
        default:                                    src_level = LEVEL_EMPTY;
      endcase
    end
  end

  assign src_sel = src_is_amo ? i_amo_wr.sel : BUF_SEL_INITIAL;
  assign src_txn = !src_is_amo && !src_is_mem && (src_flit.opcode == DAT_NCB_WR_DATA);

  // ---------------------------------------------------------------------------
  // Merge stage: byte priority and poison
  // ---------------------------------------------------------------------------

  logic         [BE_W*LEVEL_W-1:0] line_level     [ROWS];
  logic         [    POISON_W-1:0] line_poison    [ROWS];

  logic                            in_valid_r;
  logic         [       SRC_W-1:0] in_src_r;
  logic                            in_amo_r;
  logic                            in_mem_r;
  logic         [    NUM_DBUF-1:0] in_ctx_match_r;
  logic                            in_three_r;
  logic                            in_txn_r;
  kh_buf_sel_e                     in_sel_r;
  logic         [     LEVEL_W-1:0] in_level_r;
  // Node IDs and DBID of an incoming beat are not used
  /* verilator lint_off UNUSEDSIGNAL */
  kh_dat_flit_t                    in_flit_r;
  /* verilator lint_on UNUSEDSIGNAL */

  kh_ctx_t                         in_ctx;
  logic                            in_is_amo;
  logic                            in_is_mem;
  logic         [     LEVEL_W-1:0] in_level;
  logic                            in_stray;
  logic         [      DBUF_W-1:0] in_buf;
  logic         [       ROW_W-1:0] in_row;
  logic         [BE_W*LEVEL_W-1:0] in_old_level;
  logic         [BE_W*LEVEL_W-1:0] in_new_level;
  logic         [    POISON_W-1:0] in_new_poison;
  logic         [        BE_W-1:0] in_win;
  logic         [        BE_W-1:0] in_keep;
  logic                            in_write;
  logic                            in_read;
  logic                            in_derr;

  always_ff @(posedge shared_gclk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= |src_gnt;
    end
  end

  always_ff @(posedge shared_gclk) begin
    if (|src_gnt) begin
      in_src_r       <= src_pick;
      in_amo_r       <= src_gnt[SRC_AMO];
      in_mem_r       <= |src_gnt[SRC_AMO-1:NUM_RN];
      in_flit_r      <= src_flit;
      in_ctx_match_r <= src_ctx_match;
      in_three_r     <= src_three;
      in_txn_r       <= src_txn;
      in_sel_r       <= src_sel;
      in_level_r     <= src_level;
    end
  end

  assign in_ctx    = in_flit_r.txn_id[CTX_W-1:0];
  // The source kind is decoded from the one-hot grant as it is loaded. It
  // selects the beat's place and level for every buffer's hit.
  assign in_is_amo = in_amo_r;
  assign in_is_mem = in_mem_r;
  assign in_derr   = (in_flit_r.resp_err == ERR_DERR);

  // A buffer freed since the compare drops out, so its beat is a stray. A
  // context with three buffers keeps requester write data apart.
  logic        [NUM_DBUF-1:0] in_ctx_match;
  logic        [NUM_DBUF-1:0] in_hit;
  kh_buf_sel_e                in_sel;

  assign in_ctx_match = in_ctx_match_r & used_r;

  assign in_sel = (in_txn_r && in_three_r) ? BUF_SEL_TXN : in_sel_r;

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) in_hit[b] = in_ctx_match[b] && (buf_sel_r[b] == in_sel);
  end

  assign in_level = in_level_r;


  // A buffer allocated in the last cycle is cleared in this one, so a beat
  // that finds it is a stray
  assign in_stray = (in_hit == '0) || ((in_hit & alloc_mask_r) != '0) || (in_level == LEVEL_EMPTY);
  assign in_buf   = index_of(in_hit);
  assign in_row   = {in_buf, in_flit_r.data_id};

  // Old levels and poison are selected by the one-hot hit, which keeps the
  // encode and decode of the buffer number off the merge path. The hit waits
  // for a beat in the stage, because the merge registers keep the last beat,
  // whose context match can name buffers since given to other contexts.
  logic [ROWS-1:0] in_row_hit;
  logic [POISON_W-1:0] in_old_poison;

  always_comb begin
    in_old_level  = '0;
    in_old_poison = '0;
    for (int r = 0; r < ROWS; r++) begin
      in_row_hit[r] = in_valid_r && in_hit[r/BEATS] && (in_flit_r.data_id == BEAT_W'(r % BEATS));
      in_old_level  = in_old_level | (line_level[r] & {(BE_W * LEVEL_W) {in_row_hit[r]}});
      in_old_poison = in_old_poison | (line_poison[r] & {POISON_W{in_row_hit[r]}});
    end
  end

  // A byte is taken when enabled and at least as strong as what it replaces
  always_comb begin
    for (int b = 0; b < BE_W; b++) begin
      in_win[b] = in_valid_r && !in_stray && in_flit_r.be[b]
               && (in_level >= in_old_level[b*LEVEL_W+:LEVEL_W]);
      in_keep[b] = !in_win[b] && (in_old_level[b*LEVEL_W+:LEVEL_W] != LEVEL_EMPTY);
      in_new_level[b*LEVEL_W+:LEVEL_W] = in_win[b] ? in_level : in_old_level[b*LEVEL_W+:LEVEL_W];
    end
  end

  // A chunk's poison covers only its bytes above the clean level when it
  // holds any, because those are the only bytes written to memory, and clean
  // bytes then neither add poison nor keep it. Otherwise poison is replaced
  // when no old byte stays and merged when some do.
  logic [    BE_W-1:0] in_keep_written;
  logic [POISON_W-1:0] in_beat_poison;
  logic [POISON_W-1:0] in_chunk_keep;
  logic [POISON_W-1:0] in_chunk_keep_written;
  logic                in_written;

  assign in_written = in_level >= LEVEL_DIRTY;

  always_comb begin
    for (int b = 0; b < BE_W; b++) begin
      in_keep_written[b] = in_keep[b] && (in_old_level[b*LEVEL_W+:LEVEL_W] >= LEVEL_DIRTY);
    end
  end

  always_comb begin
    for (int c = 0; c < POISON_W; c++) begin
      in_beat_poison[c]        = in_flit_r.poison[c] || in_derr;
      in_chunk_keep[c]         = |in_keep[c*CHUNK_BYTES+:CHUNK_BYTES];
      in_chunk_keep_written[c] = |in_keep_written[c*CHUNK_BYTES+:CHUNK_BYTES];
      if (!(|in_win[c*CHUNK_BYTES+:CHUNK_BYTES])) begin
        in_new_poison[c] = in_old_poison[c];
      end else if (in_written) begin
        in_new_poison[c] = in_beat_poison[c] || (in_chunk_keep_written[c] && in_old_poison[c]);
      end else if (in_chunk_keep_written[c]) begin
        in_new_poison[c] = in_old_poison[c];
      end else begin
        in_new_poison[c] = in_beat_poison[c] || (in_chunk_keep[c] && in_old_poison[c]);
      end
    end
  end

  // Old data is needed only when some bytes stay and some are replaced
  assign in_write = |in_win;
  assign in_read  = in_write && (|in_keep);

  // Byte levels and poison, one clock gate per buffer. The hit row loads its
  // merged value without waiting for the write decision, because a beat that
  // takes no byte merges to the row's own value.
  logic [BE_W*LEVEL_W-1:0] level_nxt [ROWS];
  logic [    POISON_W-1:0] poison_nxt[ROWS];

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      level_nxt[r]  = line_level[r];
      poison_nxt[r] = line_poison[r];
      if (alloc_mask_r[r/BEATS]) begin
        level_nxt[r]  = '0;
        poison_nxt[r] = '0;
      end
    end
    for (int r = 0; r < ROWS; r++) begin
      if (in_row_hit[r] && !alloc_mask_r[r/BEATS]) begin
        level_nxt[r]  = in_new_level;
        poison_nxt[r] = in_new_poison;
      end
    end
  end

  for (genvar b = 0; b < NUM_DBUF; b++) begin : g_line
    logic                    gclk;
    logic [BE_W*LEVEL_W-1:0] level_r [BEATS];
    logic [    POISON_W-1:0] poison_r[BEATS];

    kh_clkgate u_cg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_en     (o_cg_en[b]),
        .i_test_en(1'b0),
        .o_gclk   (gclk)
    );

    always_ff @(posedge gclk) begin
      for (int k = 0; k < BEATS; k++) begin
        level_r[k]  <= level_nxt[b*BEATS+k];
        poison_r[k] <= poison_nxt[b*BEATS+k];
      end
    end

    for (genvar k = 0; k < BEATS; k++) begin : g_beat
      assign line_level[b*BEATS+k]  = level_r[k];
      assign line_poison[b*BEATS+k] = poison_r[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Write stage
  // ---------------------------------------------------------------------------

  logic                     wr_valid_r;
  logic                     wr_write_r;
  logic                     wr_read_r;
  logic                     wr_bypass_r;
  logic        [ ROW_W-1:0] wr_row_r;
  logic        [  BE_W-1:0] wr_win_r;
  logic        [DATA_W-1:0] wr_data_r;
  logic                     wr_stray_r;
  logic                     wr_from_rn_r;
  logic                     wr_from_amo_r;
  logic        [ SRC_W-1:0] wr_src_r;
  kh_dat_evt_t              wr_evt_r;

  logic                     ram_re;
  logic        [ ROW_W-1:0] ram_raddr;
  logic        [DATA_W-1:0] ram_rdata;
  logic                     ram_we;
  logic        [DATA_W-1:0] old_data;
  logic        [DATA_W-1:0] merged;
  logic        [DATA_W-1:0] last_data_r;

  assign ram_we = wr_valid_r && wr_write_r;

  always_ff @(posedge shared_gclk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= in_valid_r;
    end
  end

  // The row read now misses a write of the same row in this cycle, so that
  // write's data is taken from last_data_r instead.
  always_ff @(posedge shared_gclk) begin
    if (in_valid_r) begin
      wr_write_r        <= in_write;
      wr_read_r         <= in_read;
      wr_bypass_r       <= ram_we && (wr_row_r == in_row);
      wr_row_r          <= in_row;
      wr_win_r          <= in_win;
      wr_data_r         <= in_flit_r.data;
      wr_stray_r        <= in_stray;
      wr_from_rn_r      <= !in_is_mem && !in_is_amo;
      wr_from_amo_r     <= in_is_amo;
      wr_src_r          <= in_src_r;
      wr_evt_r.ctx      <= in_ctx;
      wr_evt_r.port     <= in_src_r[RN_W-1:0];
      wr_evt_r.opcode   <= in_flit_r.opcode;
      wr_evt_r.resp     <= in_flit_r.resp;
      wr_evt_r.resp_err <= in_flit_r.resp_err;
      wr_evt_r.data_id  <= in_flit_r.data_id;
    end
  end

  always_comb begin
    old_data = wr_data_r;
    if (wr_read_r) old_data = wr_bypass_r ? last_data_r : ram_rdata;
    for (int b = 0; b < BE_W; b++) begin
      merged[b*8+:8] = wr_win_r[b] ? wr_data_r[b*8+:8] : old_data[b*8+:8];
    end
  end

  always_ff @(posedge shared_gclk) begin
    if (ram_we) last_data_r <= merged;
  end

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------

  // The read port's users decide late in the cycle, so its gate opens for
  // any of them that could read: a beat in the merge stage, an atomic read
  // and a queued send or memory write. The write is known from flops.
  logic ram_rclk_en;
  logic rd_pending;

  assign ram_rclk_en = in_valid_r || i_amo_rd_valid || rd_pending;

  kh_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ROWS)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rclk_en(ram_rclk_en),
      .i_re     (ram_re),
      .i_raddr  (ram_raddr),
      .o_rdata  (ram_rdata),
      .i_wclk_en(ram_we),
      .i_we     (ram_we),
      .i_waddr  (wr_row_r),
      .i_wdata  (merged)
  );

  // ---------------------------------------------------------------------------
  // Atomic unit reads
  // ---------------------------------------------------------------------------

  logic                amo_rd_go;
  logic [   ROW_W-1:0] amo_rd_row;
  logic                amo_rd_valid_r;
  logic                amo_rd_bypass_r;
  logic [POISON_W-1:0] amo_rd_poison_r;

  logic [NUM_DBUF-1:0] amo_rd_hit;

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      amo_rd_hit[b] = used_r[b] && (buf_ctx_r[b] == i_amo_rd.ctx) && (buf_sel_r[b] == i_amo_rd.sel);
    end
  end

  assign amo_rd_row = {index_of(amo_rd_hit), i_amo_rd.beat};
  assign amo_rd_go  = i_amo_rd_valid && !(in_valid_r && in_read)
                   && !(in_valid_r && (in_ctx == i_amo_rd.ctx));
  assign o_amo_rd_ready = amo_rd_go;

  always_ff @(posedge shared_gclk) begin
    if (!i_rst_n) begin
      amo_rd_valid_r <= 1'b0;
    end else begin
      amo_rd_valid_r <= amo_rd_go;
    end
  end

  always_ff @(posedge shared_gclk) begin
    if (amo_rd_go) begin
      amo_rd_bypass_r <= ram_we && (wr_row_r == amo_rd_row);
      amo_rd_poison_r <= line_poison[amo_rd_row];
    end
  end

  assign o_amo_rd_data_valid  = amo_rd_valid_r;
  assign o_amo_rd_data.data   = amo_rd_bypass_r ? last_data_r : ram_rdata;
  assign o_amo_rd_data.poison = amo_rd_poison_r;

  // ---------------------------------------------------------------------------
  // Reads and data out
  // ---------------------------------------------------------------------------

  logic             rd_go;
  logic [ROW_W-1:0] rd_sel_row;
  logic             rd_busy;
  logic             rd_cg_en;

  kh_dbuf_rd #(
      .LEVEL_W    (LEVEL_W),
      .LEVEL_DIRTY(LEVEL_DIRTY)
  ) u_rd (
      .i_clk           (i_clk),
      .i_gclk          (shared_gclk),
      .i_cg_en         (o_cg_en_shared),
      .i_rst_n         (i_rst_n),
      .i_send_valid    (i_send_valid),
      .i_send          (i_send),
      .o_send_ready    (o_send_ready),
      .o_send_room     (o_send_room),
      .i_sn_rd_valid   (i_sn_rd_valid),
      .i_sn_rd         (i_sn_rd),
      .o_sn_rd_ready   (o_sn_rd_ready),
      .i_used          (used_r),
      .i_buf_ctx       (buf_ctx_r),
      .i_buf_sel       (buf_sel_r),
      .i_line_level    (line_level),
      .i_line_poison   (line_poison),
      .i_merge_valid   (in_valid_r),
      .i_merge_ctx     (in_ctx),
      .i_merge_read    (in_valid_r && in_read),
      .i_amo_read      (amo_rd_go),
      .o_rd_go         (rd_go),
      .o_rd_pending    (rd_pending),
      .o_rd_row        (rd_sel_row),
      .i_ram_we        (ram_we),
      .i_ram_waddr     (wr_row_r),
      .i_ram_rdata     (ram_rdata),
      .i_last_data     (last_data_r),
      .o_rn_dat_valid  (o_rn_dat_valid),
      .o_rn_dat_flit   (o_rn_dat_flit),
      .i_rn_dat_count  (i_rn_dat_count),
      .o_rn_push       (rn_push),
      .o_rn_push_buf   (rn_push_buf),
      .o_sn_dat_valid  (o_sn_dat_valid),
      .o_sn_dat_flit   (o_sn_dat_flit),
      .i_sn_dat_ready  (i_sn_dat_ready),
      .o_sent_evt_valid(o_sent_evt_valid),
      .o_sent_evt      (o_sent_evt),
      .o_busy          (rd_busy),
      .o_cg_en         (rd_cg_en)
  );


  // The merge stage has the read port first, then the atomic unit
  assign ram_re = (in_valid_r && in_read) || amo_rd_go || rd_go;

  always_comb begin
    if (in_valid_r && in_read) begin
      ram_raddr = in_row;
    end else if (amo_rd_go) begin
      ram_raddr = amo_rd_row;
    end else begin
      ram_raddr = rd_sel_row;
    end
  end

  // ---------------------------------------------------------------------------
  // Events, errors and status
  // ---------------------------------------------------------------------------

  assign o_dat_evt_valid = wr_valid_r && wr_from_rn_r && !wr_stray_r;
  assign o_dat_evt = wr_evt_r;

  // Source port as a node ID: RN ports first, then the SN-F ports
  assign o_err_valid = wr_valid_r && wr_stray_r;
  assign o_err.count = ERR_CNT_W'(1);
  assign o_err.kind = EVT_ERR_STRAY_DAT;
  always_comb begin
    if (wr_from_rn_r) begin
      o_err.port = (RN_W + 1)'(wr_src_r);
    end else if (wr_from_amo_r) begin
      o_err.port = (RN_W + 1)'(NODE_HN);
    end else begin
      o_err.port = (RN_W + 1)'(NODE_SN_BASE) + (RN_W + 1)'(wr_src_r) - (RN_W + 1)'(NUM_RN);
    end
  end
  assign o_err.addr = '0;

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      o_cg_en[b] = alloc_mask_r[b] || (in_valid_r && in_ctx_match[b])
                || (ram_we && (wr_row_r[ROW_W-1:BEAT_W] == DBUF_W'(b)));
    end
  end

  // Shared logic: the map, held credits, write ingress, merge and write
  // stages, atomic unit reads and the read side. The tracker's allocation and
  // free act in their own cycle, so their valids enter directly. Every other
  // term is a flop or the valid of a neighbour's queue or register. A take
  // pulse ends while alloc_mask_r is set, and a beat pushed to a requester
  // pays its owed count while the read side's enable is high.
  assign o_cg_en_shared = i_alloc_valid || i_free_valid || (alloc_mask_r != '0)
                       || (i_dat_valid != '0) || (i_mem_wr_valid != '0) || i_amo_wr_valid
                       || i_amo_rd_valid || in_valid_r || wr_valid_r || amo_rd_valid_r
                       || free_valid_r || back_valid_r || rd_cg_en;

  assign o_used = (DBUF_W + 1)'(NUM_DBUF) - (DBUF_W + 1)'(free_count);
  assign o_busy = (|used_r) || free_valid_r || back_valid_r || in_valid_r || wr_valid_r ||
                  rd_busy || amo_rd_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [NUM_DBUF-1:0] alloc_ctx_owns;

  always_comb begin
    for (int b = 0; b < NUM_DBUF; b++) begin
      alloc_ctx_owns[b] = used_r[b] && (buf_ctx_r[b] == i_alloc.ctx);
    end
  end

  // No two buffers in use share an owner and a place
  for (genvar b = 0; b < NUM_DBUF; b++) begin : g_buf_check
    for (genvar o = b + 1; o < NUM_DBUF; o++) begin : g_other
      a_owned_once :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        used_r[b] && used_r[o] |-> (buf_ctx_r[b] != buf_ctx_r[o]) || (buf_sel_r[b] != buf_sel_r[o]));
    end
  end

  a_alloc_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (i_alloc.count != '0) && ctx_in_range(
      TXN_ID_W'(i_alloc.ctx)
  ));
  a_alloc_fresh_ctx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> alloc_ctx_owns == '0);
  a_alloc_free_bufs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alloc_mask & used_r) == '0);
  a_source_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r |-> (in_amo_r == (in_src_r == SRC_W'(SRC_AMO))) &&
    (in_mem_r == ((in_src_r >= SRC_W'(NUM_RN)) && (in_src_r != SRC_W'(SRC_AMO)))));
  a_alloc_not_freed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_free_valid |-> i_alloc.ctx != i_free_ctx);
  a_beat_to_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_valid_r && !in_stray |-> used_r[in_buf]);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {in_valid_r && in_read, amo_rd_go, rd_go}
  ));
  a_amo_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) amo_rd_go |-> $onehot(amo_rd_hit));
  a_amo_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_amo_rd_valid && !o_amo_rd_ready |=> i_amo_rd_valid && $stable(
      i_amo_rd
  ));
  a_amo_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_amo_wr_valid && !o_amo_wr_ready |=> i_amo_wr_valid && $stable(
      i_amo_wr
  ) && $stable(
      i_amo_wr_data
  ));

  // Held credits
  a_send_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid && i_alloc.send |-> (32'(i_alloc.port) < NUM_RN))
  else $error("line buffer send allocation names no RN port");
  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_crd_take));
  a_back_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(back_hit));
  a_push_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rn_push |-> used_r[rn_push_buf] && (owed_r[rn_push_buf] != '0)
    && (o_rn_dat_valid == (NUM_RN'(1) << buf_port_r[rn_push_buf])))
  else $error("line-buffer beat pushed to a requester without a held credit");

  for (genvar b = 0; b < NUM_DBUF; b++) begin : g_owed_check
    a_owed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owed_r[b]) <= BEATS);
    a_owed_initial :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      owed_r[b] != '0 |-> buf_sel_r[b] == BUF_SEL_INITIAL);
    // A buffer owes nothing once its free has been reported
    a_owed_freed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !used_r[b] && !owed_clear[b] |-> owed_r[b] == '0)
    else $error("line buffer free keeps its held credits");
    a_owed_one_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({owed_load[b], owed_paid[b], owed_clear[b] && used_r[b]}));
  end

  // Clock-gate hold
  a_cg_hold_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (owed_nxt != owed_r) || (take_nxt != take_r) || (back_nxt != back_r)
    || (i_free_valid != free_valid_r) || (free_valid_r != back_valid_r) || i_free_valid
    |-> o_cg_en_shared)
  else $error("line buffer held credits change with the shared clock enable low");
  a_cg_hold_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (used_nxt != used_r) || i_alloc_valid || (alloc_mask_r != '0) |-> o_cg_en_shared)
  else $error("line buffer map changes with the shared clock enable low");
  a_cg_hold_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (src_gnt != '0) || in_valid_r || wr_valid_r |-> o_cg_en_shared)
  else $error("line buffer merge stages change with the shared clock enable low");
  a_cg_hold_amo_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    amo_rd_go || amo_rd_valid_r |-> o_cg_en_shared)
  else $error("line buffer atomic read stage changes with the shared clock enable low");

  a_row_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(in_row_hit))
  else $error("line buffer beat hits more than one row");

  // Case inequality, because a line is unknown until its first allocation
  for (genvar r = 0; r < ROWS; r++) begin : g_row_check
    a_cg_hold_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((level_nxt[r] !== line_level[r]) || (poison_nxt[r] !== line_poison[r])) |-> o_cg_en[r/BEATS])
    else $error("line buffer levels or poison change with the clock enable low");
  end
`endif

endmodule
