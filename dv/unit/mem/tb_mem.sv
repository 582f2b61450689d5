// =============================================================================
// tb_mem.sv  Memory requester and line buffers with SN-F and egress models
// =============================================================================

module tb_mem;

  import kh_pkg::*;

  localparam int SN_LAT  = 12;
  localparam int TIMEOUT = 3000;
  localparam kh_txn_id_t SN_DBID_BASE = 8'h40;

  logic i_clk = 1'b0;
  logic i_rst_n;
  int   cycle;

  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------

  logic                          rd_valid;
  kh_mem_rd_t                    rd;
  logic                          rd_ready;
  logic                          dec_valid;
  kh_mem_dec_t                   dec;
  logic                          wr_valid;
  kh_mem_wr_t                    wr;
  logic                          wr_ready;
  logic          [NUM_SNF-1:0]   rd_evt_valid;
  kh_mem_evt_t   [NUM_SNF-1:0]   rd_evt;
  logic          [NUM_SNF-1:0]   wr_evt_valid;
  kh_mem_evt_t   [NUM_SNF-1:0]   wr_evt;
  logic          [NUM_SNF-1:0]   sn_req_valid;
  kh_req_flit_t  [NUM_SNF-1:0]   sn_req_flit;
  logic          [NUM_SNF-1:0]   sn_req_ready;
  logic          [NUM_SNF-1:0]   sn_rsp_valid;
  kh_rsp_flit_t  [NUM_SNF-1:0]   sn_rsp_flit;
  logic          [NUM_SNF-1:0]   sn_dat_valid;
  kh_dat_flit_t  [NUM_SNF-1:0]   sn_dat_flit;
  logic          [NUM_SNF-1:0]   sn_dat_ready;
  logic          [NUM_SNF-1:0]   mem_dat_valid;
  kh_dat_flit_t  [NUM_SNF-1:0]   mem_dat_flit;
  kh_dmt_count_t [NUM_SNF-1:0]   mem_dat_count;
  logic          [NUM_SNF-1:0]   buf_wr_valid;
  kh_dat_flit_t  [NUM_SNF-1:0]   buf_wr_flit;
  logic          [NUM_SNF-1:0]   buf_wr_ready;
  logic          [NUM_SNF-1:0]   buf_rd_valid;
  kh_buf_sn_rd_t [NUM_SNF-1:0]   buf_rd;
  logic          [NUM_SNF-1:0]   buf_rd_ready;
  logic                          sent_evt_valid;
  kh_sent_evt_t                  sent_evt;
  logic                          mem_busy;
  logic [NUM_RN-1:0] amo_busy;
  logic          [NUM_SNF-1:0]   mem_cg_en;
  logic                          mem_err_valid;
  kh_err_evt_t                   mem_err;

  logic                          alloc_valid;
  kh_buf_alloc_t                 alloc;
  logic                          alloc_gnt;
  logic                          free_valid;
  kh_ctx_t                       free_ctx;
  logic          [ NUM_RN-1:0]   crd_take;
  kh_crd_back_t                  crd_back;
  logic          [ NUM_RN-1:0]   dat_valid;
  kh_dat_flit_t  [ NUM_RN-1:0]   dat_flit;
  logic          [ NUM_RN-1:0]   dat_ready;
  logic                          dat_evt_valid;
  kh_dat_evt_t                   dat_evt;
  logic                          send_valid;
  kh_buf_send_t                  send;
  logic                          send_ready;
  logic          [ NUM_RN-1:0]   send_room;
  logic          [ NUM_RN-1:0]   buf_rn_valid;
  kh_dat_flit_t  [ NUM_RN-1:0]   buf_rn_flit;
  kh_dmt_count_t                 buf_rn_count;
  logic          [ NUM_RN-1:0]   buf_rn_hold;
  logic          [NUM_SNF-1:0]   sn_out_valid;
  kh_dat_flit_t  [NUM_SNF-1:0]   sn_out_flit;
  logic                          amo_rd_valid;
  kh_buf_ref_t                   amo_rd;
  logic                          amo_rd_ready;
  logic                          amo_rd_data_valid;
  kh_buf_beat_t                  amo_rd_data;
  logic                          amo_wr_valid;
  kh_buf_ref_t                   amo_wr;
  kh_buf_beat_t                  amo_wr_data;
  logic                          amo_wr_ready;
  logic                          dbuf_busy;
  logic          [NUM_DBUF-1:0]  dbuf_cg_en;
  logic                          dbuf_err_valid;
  kh_err_evt_t                   dbuf_err;

  kh_mem u_mem (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_rd_valid      (rd_valid),
    .i_rd            (rd),
    .o_rd_ready      (rd_ready),
    .i_dec_valid     (dec_valid),
    .i_dec           (dec),
    .i_wr_valid      (wr_valid),
    .i_wr            (wr),
    .o_wr_ready      (wr_ready),
    .o_rd_evt_valid  (rd_evt_valid),
    .o_rd_evt        (rd_evt),
    .o_wr_evt_valid  (wr_evt_valid),
    .o_wr_evt        (wr_evt),
    .o_sn_req_valid  (sn_req_valid),
    .o_sn_req_flit   (sn_req_flit),
    .i_sn_req_ready  (sn_req_ready),
    .i_sn_rsp_valid  (sn_rsp_valid),
    .i_sn_rsp_flit   (sn_rsp_flit),
    .i_sn_dat_valid  (sn_dat_valid),
    .i_sn_dat_flit   (sn_dat_flit),
    .o_sn_dat_ready  (sn_dat_ready),
    .o_rn_dat_valid  (mem_dat_valid),
    .o_rn_dat_flit   (mem_dat_flit),
    .i_rn_dat_count  (mem_dat_count),
    .o_buf_wr_valid  (buf_wr_valid),
    .o_buf_wr_flit   (buf_wr_flit),
    .i_buf_wr_ready  (buf_wr_ready),
    .o_buf_rd_valid  (buf_rd_valid),
    .o_buf_rd        (buf_rd),
    .i_buf_rd_ready  (buf_rd_ready),
    .i_sent_evt_valid(sent_evt_valid),
    .i_sent_evt      (sent_evt),
    .o_amo_busy      (amo_busy),
    .o_busy          (mem_busy),
    .o_cg_en         (mem_cg_en),
    .o_err_valid     (mem_err_valid),
    .o_err           (mem_err)
  );

  kh_dbuf u_dbuf (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_alloc_valid      (alloc_valid),
    .i_alloc            (alloc),
    .o_alloc_gnt        (alloc_gnt),
    .i_free_valid       (free_valid),
    .i_free_ctx         (free_ctx),
    .o_crd_take         (crd_take),
    .o_crd_back         (crd_back),
    .i_dat_valid        (dat_valid),
    .i_dat_flit         (dat_flit),
    .o_dat_ready        (dat_ready),
    .i_mem_wr_valid     (buf_wr_valid),
    .i_mem_wr_flit      (buf_wr_flit),
    .o_mem_wr_ready     (buf_wr_ready),
    .o_dat_evt_valid    (dat_evt_valid),
    .o_dat_evt          (dat_evt),
    .i_send_valid       (send_valid),
    .i_send             (send),
    .o_send_ready       (send_ready),
    .o_send_room        (send_room),
    .o_rn_dat_valid     (buf_rn_valid),
    .o_rn_dat_flit      (buf_rn_flit),
    .i_rn_dat_count     (buf_rn_count),
    .i_sn_rd_valid      (buf_rd_valid),
    .i_sn_rd            (buf_rd),
    .o_sn_rd_ready      (buf_rd_ready),
    .o_sn_dat_valid     (sn_out_valid),
    .o_sn_dat_flit      (sn_out_flit),
    .i_sn_dat_ready     ('1),
    .o_sent_evt_valid   (sent_evt_valid),
    .o_sent_evt         (sent_evt),
    .i_amo_rd_valid     (amo_rd_valid),
    .i_amo_rd           (amo_rd),
    .o_amo_rd_ready     (amo_rd_ready),
    .o_amo_rd_data_valid(amo_rd_data_valid),
    .o_amo_rd_data      (amo_rd_data),
    .i_amo_wr_valid     (amo_wr_valid),
    .i_amo_wr           (amo_wr),
    .i_amo_wr_data      (amo_wr_data),
    .o_amo_wr_ready     (amo_wr_ready),
    .o_busy             (dbuf_busy),
    .o_cg_en            (dbuf_cg_en),
    .o_err_valid        (dbuf_err_valid),
    .o_err              (dbuf_err)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int    checks;
  int    fails;
  int    tests_run;
  int    tests_failed;
  int    fails_before;
  string test_name;

  task automatic check(input bit cond, input string msg);
    checks++;
    if (!cond) begin
      fails++;
      $display("FAIL [cycle %0d] %s: %s", cycle, test_name, msg);
    end
  endtask

  function automatic logic [DATA_W-1:0] pattern(input int seed, input int beat);
    logic [DATA_W-1:0] data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[w*32+:32] = 32'(seed) * 32'h9E37_79B9 + 32'(w) * 32'h0101_0101 + 32'(beat) * 32'h5A5A_0000;
    end
    return data;
  endfunction

  function automatic bit same_bytes(input logic [DATA_W-1:0] a, input logic [DATA_W-1:0] b,
                                    input logic [BE_W-1:0] be);
    for (int k = 0; k < BE_W; k++) if (be[k] && a[k*8+:8] !== b[k*8+:8]) return 1'b0;
    return 1'b1;
  endfunction

  // Lines of SN-F port 0
  function automatic kh_line_t line_on_port0(input int n);
    return kh_line_t'(32'h1000 + 2 * n);
  endfunction

  // ---------------------------------------------------------------------------
  // RN egress model
  // ---------------------------------------------------------------------------

  // One FIFO per SN-F port and RN port, as in the link, each RN port taking
  // one beat a cycle when its drain is on
  typedef struct {
    kh_dat_flit_t flit;
    int           cycle;
  } beat_log_t;

  kh_dat_flit_t      egress_q [NUM_SNF][NUM_RN][$];
  beat_log_t         rn_log   [NUM_RN][$];
  bit   [NUM_RN-1:0] drain_on;
  bit   [NUM_RN-1:0] drain_slow;
  int                egress_turn [NUM_RN];
  int                egress_overflow;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_SNF; p++) for (int n = 0; n < NUM_RN; n++) egress_q[p][n].delete();
    end else begin
      for (int n = 0; n < NUM_RN; n++) begin
        if (drain_on[n] && !(drain_slow[n] && (cycle % 3 != 0))) begin
          for (int k = 0; k < NUM_SNF; k++) begin
            int p;
            p = (egress_turn[n] + k) % NUM_SNF;
            if (egress_q[p][n].size() != 0) begin
              rn_log[n].push_back('{egress_q[p][n].pop_front(), cycle});
              egress_turn[n] = p + 1;
              break;
            end
          end
        end
      end
      for (int p = 0; p < NUM_SNF; p++) begin
        if (mem_dat_valid[p]) begin
          int n;
          n = int'(mem_dat_flit[p].tgt_id);
          if (egress_q[p][n].size() >= DMT_DEPTH) egress_overflow++;
          egress_q[p][n].push_back(mem_dat_flit[p]);
        end
      end
    end
    for (int p = 0; p < NUM_SNF; p++) begin
      for (int n = 0; n < NUM_RN; n++) mem_dat_count[p][n] <= DMT_CNT_W'(egress_q[p][n].size());
    end
  end

  // Line-buffer data to requesters
  beat_log_t buf_log [$];

  // Each port's egress FIFO of line-buffer beats drains one beat a cycle
  // unless the port is held
  int buf_fifo[NUM_RN];

  always @(posedge i_clk) begin
    for (int n = 0; n < NUM_RN; n++) begin
      if (!i_rst_n) begin
        buf_fifo[n] = 0;
      end else begin
        if (buf_fifo[n] > 0 && !buf_rn_hold[n]) buf_fifo[n]--;
        if (buf_rn_valid[n]) begin
          if (buf_fifo[n] >= DMT_DEPTH) begin
            fails++;
            $display("FAIL: line-buffer beat pushed into a full egress FIFO of port %0d", n);
          end
          buf_fifo[n]++;
          buf_log.push_back('{buf_rn_flit[n], cycle});
        end
      end
      buf_rn_count[n] <= DMT_CNT_W'(buf_fifo[n]);
    end
  end

  // ---------------------------------------------------------------------------
  // SN-F model
  // ---------------------------------------------------------------------------

  typedef struct {
    int           due;
    kh_rsp_flit_t flit;
  } sn_rsp_t;

  typedef struct {
    int           due;
    kh_dat_flit_t flit;
  } sn_dat_t;

  typedef struct {
    kh_req_flit_t flit;
    int           cycle;
  } sn_req_log_t;

  sn_req_log_t  req_log     [NUM_SNF][$];
  sn_rsp_t      rsp_q       [NUM_SNF][$];
  sn_dat_t      dat_q       [NUM_SNF][$];
  kh_dat_flit_t wdata_log   [NUM_SNF][$];
  kh_req_flit_t dbid_req    [NUM_SNF][int];
  int           dbid_beats  [NUM_SNF][int];
  int           dat_stall   [NUM_SNF];
  int           dat_sent    [NUM_SNF];
  bit           swap_beats  [kh_line_t];
  kh_resp_err_e beat_err    [kh_line_t][BEATS];
  kh_resp_err_e dbid_err    [kh_line_t];
  int           next_dbid   [NUM_SNF];
  bit           sn_req_stall;
  int           stall_left  [NUM_SNF];
  bit           sn_jitter;

  function automatic void sn_send_data(input int p, input kh_txn_id_t txn, input kh_line_t line,
                                       input int seed, input int due);
    for (int k = 0; k < BEATS; k++) begin
      sn_dat_t item;
      int      beat;
      beat               = (swap_beats.exists(line) && swap_beats[line]) ? BEATS - 1 - k : k;
      item.due           = due + k;
      item.flit          = '0;
      item.flit.src_id   = kh_sn_node(SNF_W'(p));
      item.flit.tgt_id   = NODE_HN;
      item.flit.txn_id   = txn;
      item.flit.opcode   = DAT_COMP_DATA;
      item.flit.data_id  = BEAT_W'(beat);
      item.flit.be       = '1;
      item.flit.data     = pattern(seed, beat);
      item.flit.poison   = POISON_W'(beat == 1 ? 4'b0010 : 4'b0000);
      item.flit.resp_err = beat_err.exists(line) ? beat_err[line][beat] : ERR_OK;
      dat_q[p].push_back(item);
    end
  endfunction

  function automatic void sn_send_rsp(input int p, input kh_rsp_op_e op, input kh_txn_id_t txn,
                                      input kh_txn_id_t dbid, input int due,
                                      input kh_resp_err_e err = ERR_OK);
    sn_rsp_t item;
    item.due           = due;
    item.flit          = '0;
    item.flit.src_id   = kh_sn_node(SNF_W'(p));
    item.flit.tgt_id   = NODE_HN;
    item.flit.txn_id   = txn;
    item.flit.opcode   = op;
    item.flit.dbid     = dbid;
    item.flit.resp_err = err;
    rsp_q[p].push_back(item);
  endfunction

  // Sample at the edge
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < NUM_SNF; p++) begin
        rsp_q[p].delete();
        dat_q[p].delete();
        dbid_req[p].delete();
        dbid_beats[p].delete();
        next_dbid[p] = 0;
      end
    end else begin
      for (int p = 0; p < NUM_SNF; p++) begin
        // Requests
        if (sn_req_valid[p] && sn_req_ready[p]) begin
          kh_req_flit_t req;
          kh_line_t     line;
          kh_txn_id_t   dbid;
          req  = sn_req_flit[p];
          line = req.addr[PA_W-1:LINE_OFS_W];
          req_log[p].push_back('{req, cycle});
          if (req.opcode == REQ_READ_NO_SNP) begin
            sn_send_data(p, req.txn_id, line, int'(line),
                         cycle + SN_LAT + (sn_jitter ? $urandom_range(0, 8) : 0));
          end else begin
            dbid = SN_DBID_BASE + kh_txn_id_t'(next_dbid[p]);
            next_dbid[p] = (next_dbid[p] + 1) % 64;
            dbid_req[p][int'(dbid)]   = req;
            dbid_beats[p][int'(dbid)] = 0;
            sn_send_rsp(p, RSP_DBID_RESP, req.txn_id, dbid, cycle + 3,
                        dbid_err.exists(line) ? dbid_err[line] : ERR_OK);
          end
        end

        // Write data
        if (sn_out_valid[p]) begin
          int dbid;
          wdata_log[p].push_back(sn_out_flit[p]);
          dbid = int'(sn_out_flit[p].txn_id);
          if (dbid_req[p].exists(dbid)) begin
            kh_req_flit_t req;
            kh_line_t     line;
            req  = dbid_req[p][dbid];
            line = req.addr[PA_W-1:LINE_OFS_W];
            dbid_beats[p][dbid]++;
            if (dbid_beats[p][dbid] == BEATS) begin
              if (req.opcode inside {REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE}) begin
                sn_send_data(p, req.txn_id, line, int'(line) + 7, cycle + 4);
              end else begin
                sn_send_rsp(p, RSP_COMP, req.txn_id, kh_txn_id_t'(dbid), cycle + 4);
              end
            end
          end
        end

        // Data handshake
        if (sn_dat_valid[p]) begin
          if (sn_dat_ready[p]) begin
            void'(dat_q[p].pop_front());
            dat_sent[p]++;
          end else begin
            dat_stall[p]++;
          end
        end
        if (sn_rsp_valid[p]) void'(rsp_q[p].pop_front());
      end
    end
  end

  // Drive between edges
  always @(negedge i_clk) begin
    for (int p = 0; p < NUM_SNF; p++) begin
      // Stalls come in bursts of up to 20 cycles
      if (sn_req_stall && stall_left[p] == 0 && $urandom_range(0, 9) == 0) begin
        stall_left[p] = $urandom_range(1, 20);
      end
      sn_req_ready[p] = (stall_left[p] == 0);
      if (stall_left[p] != 0) stall_left[p]--;
      sn_rsp_valid[p] = i_rst_n && (rsp_q[p].size() != 0) && (rsp_q[p][0].due <= cycle);
      sn_rsp_flit[p]  = (rsp_q[p].size() != 0) ? rsp_q[p][0].flit : '0;
      sn_dat_valid[p] = i_rst_n && (dat_q[p].size() != 0) && (dat_q[p][0].due <= cycle);
      sn_dat_flit[p]  = (dat_q[p].size() != 0) ? dat_q[p][0].flit : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Event logs
  // ---------------------------------------------------------------------------

  typedef struct {
    kh_mem_evt_t evt;
    int          cycle;
  } evt_log_t;

  evt_log_t rd_evt_log [$];
  evt_log_t wr_evt_log [$];
  evt_log_t sent_log   [$];
  int       amo_rd_accept [$];
  typedef struct {
    kh_buf_beat_t beat;
    int           cycle;
  } amo_data_log_t;
  amo_data_log_t amo_data_log [$];

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int p = 0; p < NUM_SNF; p++) begin
        if (rd_evt_valid[p]) rd_evt_log.push_back('{rd_evt[p], cycle});
        if (wr_evt_valid[p]) wr_evt_log.push_back('{wr_evt[p], cycle});
      end
      if (amo_rd_valid && amo_rd_ready) amo_rd_accept.push_back(cycle);
      if (amo_rd_data_valid) amo_data_log.push_back('{amo_rd_data, cycle});
      check(!mem_err_valid, $sformatf("memory requester error kind %0d", mem_err.kind));
      check(!dbuf_err_valid, $sformatf("line buffer error kind %0d", dbuf_err.kind));
    end
  end

  // Far data atomic flags, sampled every cycle
  typedef struct {
    logic [NUM_RN-1:0] flags;
    int                cycle;
  } amo_flag_log_t;

  amo_flag_log_t amo_flag_log [$];
  int            amo_present [$];

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      amo_flag_log.push_back('{amo_busy, cycle});
      if (wr_valid && wr.atomic) amo_present.push_back(cycle);
    end
  end

  function automatic int find_evt(input evt_log_t log [$], input int ctx, input kh_mem_evt_e kind);
    foreach (log[i]) if (int'(log[i].evt.ctx) == ctx && log[i].evt.kind == kind) return i;
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Held credit logs
  // ---------------------------------------------------------------------------

  // Grants and frees are logged in the cycle they are made, takes and backs
  // in the cycle they are seen
  typedef struct {
    int ctx;
    int port;
    int count;
    int cycle;
  } crd_log_t;

  crd_log_t gnt_log  [$];
  crd_log_t free_log [$];
  crd_log_t take_log [$];
  crd_log_t back_log [$];

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (alloc_valid && alloc_gnt && alloc.send) begin
        gnt_log.push_back('{int'(alloc.ctx), int'(alloc.port), BEATS, cycle});
      end
      if (free_valid) free_log.push_back('{int'(free_ctx), -1, 0, cycle});
      for (int n = 0; n < NUM_RN; n++) begin
        if (crd_take[n]) take_log.push_back('{-1, n, BEATS, cycle});
        if (crd_back[n] != '0) back_log.push_back('{-1, n, int'(crd_back[n]), cycle});
      end
    end
  end

  function automatic int free_cycle(input int ctx);
    foreach (free_log[i]) if (free_log[i].ctx == ctx) return free_log[i].cycle;
    return -1;
  endfunction

  // Owed count of a context's InitialData buffer, or -1 while it holds none
  function automatic int owed_of(input int ctx);
    for (int b = 0; b < NUM_DBUF; b++) begin
      if (u_dbuf.used_r[b] && int'(u_dbuf.buf_ctx_r[b]) == ctx
          && u_dbuf.buf_sel_r[b] == BUF_SEL_INITIAL) begin
        return int'(u_dbuf.owed_r[b]);
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  task automatic reset_all();
    @(negedge i_clk);
    i_rst_n      = 1'b0;
    rd_valid     = 1'b0;
    rd           = '0;
    dec_valid    = 1'b0;
    dec          = '0;
    wr_valid     = 1'b0;
    wr           = '0;
    alloc_valid  = 1'b0;
    alloc        = '0;
    free_valid   = 1'b0;
    free_ctx     = '0;
    dat_valid    = '0;
    dat_flit     = '0;
    send_valid   = 1'b0;
    send         = '0;
    buf_rn_hold  = '0;
    amo_rd_valid = 1'b0;
    amo_rd       = '0;
    amo_wr_valid = 1'b0;
    amo_wr       = '0;
    amo_wr_data  = '0;
    drain_on     = '1;
    sn_req_stall = 1'b0;
    sn_jitter    = 1'b0;
    drain_slow   = '0;
    swap_beats.delete();
    beat_err.delete();
    dbid_err.delete();
    for (int n = 0; n < NUM_RN; n++) begin
      rn_log[n].delete();
      egress_turn[n] = 0;
    end
    for (int p = 0; p < NUM_SNF; p++) begin
      req_log[p].delete();
      wdata_log[p].delete();
      dat_stall[p] = 0;
      dat_sent[p]  = 0;
    end
    buf_log.delete();
    rd_evt_log.delete();
    wr_evt_log.delete();
    amo_rd_accept.delete();
    amo_data_log.delete();
    amo_flag_log.delete();
    amo_present.delete();
    gnt_log.delete();
    free_log.delete();
    take_log.delete();
    back_log.delete();
    egress_overflow = 0;
    repeat (3) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (2) @(negedge i_clk);
  endtask

  task automatic begin_test(input string name);
    if (test_name != "") begin
      tests_run++;
      if (fails != fails_before) tests_failed++;
    end
    test_name = name;
    reset_all();
    fails_before = fails;
    $display("--- %s", name);
  endtask

  task automatic issue_rd(input int ctx, input kh_line_t line, input int rn, input int txn);
    @(negedge i_clk);
    rd_valid    = 1'b1;
    rd          = '0;
    rd.ctx      = kh_ctx_t'(ctx);
    rd.line     = line;
    rd.mode     = RD_DMT;
    rd.port     = RN_W'(rn);
    rd.txn_id   = kh_txn_id_t'(txn);
    rd.resp     = '{pass_dirty: 1'b0, state: CS_UC};
    rd.resp_err = ERR_OK;
    forever begin
      @(posedge i_clk);
      if (rd_ready) break;
    end
    @(negedge i_clk);
    rd_valid = 1'b0;
  endtask

  task automatic issue_wr(input kh_mem_wr_t req);
    @(negedge i_clk);
    wr_valid = 1'b1;
    wr       = req;
    forever begin
      @(posedge i_clk);
      if (wr_ready) break;
    end
    @(negedge i_clk);
    wr_valid = 1'b0;
  endtask

  task automatic alloc_bufs(input int ctx, input int count);
    @(negedge i_clk);
    alloc_valid       = 1'b1;
    alloc             = '0;
    alloc.ctx         = kh_ctx_t'(ctx);
    alloc.count       = 2'(count);
    alloc.use_reserve = 1'b1;
    #0.5;
    check(alloc_gnt === 1'b1, $sformatf("buffers for context %0d not granted", ctx));
    @(negedge i_clk);
    alloc_valid = 1'b0;
  endtask

  // A flow that sends line-buffer data to its requester, outside the reserve
  task automatic alloc_send(input int ctx, input int count, input int port);
    @(negedge i_clk);
    alloc_valid       = 1'b1;
    alloc             = '0;
    alloc.ctx         = kh_ctx_t'(ctx);
    alloc.count       = 2'(count);
    alloc.send        = 1'b1;
    alloc.port        = RN_W'(port);
    #0.5;
    check(alloc_gnt === 1'b1, $sformatf("send buffers for context %0d not granted", ctx));
    @(negedge i_clk);
    alloc_valid = 1'b0;
  endtask

  task automatic free_bufs(input int ctx);
    @(negedge i_clk);
    free_valid = 1'b1;
    free_ctx   = kh_ctx_t'(ctx);
    @(negedge i_clk);
    free_valid = 1'b0;
  endtask

  task automatic rn_data(input int port, input int ctx, input kh_dat_op_e op, input int beat,
                         input logic [DATA_W-1:0] data, input logic [BE_W-1:0] be,
                         input logic [POISON_W-1:0] poison);
    @(negedge i_clk);
    dat_valid[port]         = 1'b1;
    dat_flit[port]          = '0;
    dat_flit[port].src_id   = kh_node_id_t'(port);
    dat_flit[port].tgt_id   = NODE_HN;
    dat_flit[port].txn_id   = kh_txn_id_t'(ctx);
    dat_flit[port].opcode   = op;
    dat_flit[port].data_id  = BEAT_W'(beat);
    dat_flit[port].be       = be;
    dat_flit[port].data     = data;
    dat_flit[port].poison   = poison;
    forever begin
      @(posedge i_clk);
      if (dat_ready[port]) break;
    end
    @(negedge i_clk);
    dat_valid[port] = 1'b0;
  endtask

  task automatic snp_data(input int port, input int ctx, input kh_dat_op_e op, input int beat,
                          input logic [DATA_W-1:0] data, input bit pass_dirty,
                          input kh_resp_err_e resp_err, input logic [POISON_W-1:0] poison);
    @(negedge i_clk);
    dat_valid[port]         = 1'b1;
    dat_flit[port]          = '0;
    dat_flit[port].src_id   = kh_node_id_t'(port);
    dat_flit[port].tgt_id   = NODE_HN;
    dat_flit[port].txn_id   = kh_txn_id_t'(ctx);
    dat_flit[port].opcode   = op;
    dat_flit[port].resp     = '{pass_dirty: pass_dirty, state: CS_I};
    dat_flit[port].resp_err = resp_err;
    dat_flit[port].data_id  = BEAT_W'(beat);
    dat_flit[port].be       = '1;
    dat_flit[port].data     = data;
    dat_flit[port].poison   = poison;
    forever begin
      @(posedge i_clk);
      if (dat_ready[port]) break;
    end
    @(negedge i_clk);
    dat_valid[port] = 1'b0;
  endtask

  task automatic amo_write(input int ctx, input kh_buf_sel_e sel, input int beat,
                           input logic [DATA_W-1:0] data, input logic [POISON_W-1:0] poison);
    @(negedge i_clk);
    amo_wr_valid       = 1'b1;
    amo_wr.ctx         = kh_ctx_t'(ctx);
    amo_wr.sel         = sel;
    amo_wr.beat        = BEAT_W'(beat);
    amo_wr_data.data   = data;
    amo_wr_data.poison = poison;
    forever begin
      @(posedge i_clk);
      if (amo_wr_ready) break;
    end
    @(negedge i_clk);
    amo_wr_valid = 1'b0;
  endtask

  // Three buffers for a far atomic, and its TxnData from RN port
  task automatic atomic_txn_data(input int port, input int ctx, input int seed,
                                 input logic [BE_W-1:0] first_be, input logic [BE_W-1:0] later_be);
    alloc_bufs(ctx, 3);
    for (int b = 0; b < BEATS; b++) begin
      rn_data(port, ctx, DAT_NCB_WR_DATA, b, pattern(seed, b), b == 0 ? first_be : later_be, '0);
    end
  endtask

  // Far atomic request, its TxnData in the context's TxnData buffer
  function automatic kh_mem_wr_t far_atomic(input int ctx, input kh_line_t line, input kh_req_op_e opcode,
                                            input kh_amo_op_e amo_op, input int size, input int offset,
                                            input int port, input kh_txn_id_t txn_id);
    kh_mem_wr_t req;
    req        = '0;
    req.ctx    = kh_ctx_t'(ctx);
    req.line   = line;
    req.sel    = BUF_SEL_TXN;
    req.atomic = 1'b1;
    req.opcode = opcode;
    req.amo_op = amo_op;
    req.size   = 3'(size);
    req.offset = LINE_OFS_W'(offset);
    req.port   = RN_W'(port);
    req.txn_id = txn_id;
    return req;
  endfunction

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while ((mem_busy || dat_q[0].size() != 0 || rsp_q[0].size() != 0) && waited < limit) begin
      @(negedge i_clk);
      waited++;
    end
    check(waited < limit, "memory requester still busy");
  endtask

  // End state of a long case
  task automatic check_settled();
    check(egress_overflow == 0, "a beat was sent to a full egress FIFO");
    check(!mem_busy, "memory requester still busy");
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------

  // A requester whose egress is stopped keeps its beats parked, and a read of
  // another requester on the same SN-F port passes it at the unloaded pace
  task automatic case_slow_requester();
    int         unloaded;
    int         start;
    int         fast_done;
    int         order [$];
    kh_line_t   line;

    begin_test("slow_requester");

    // Unloaded reference
    start = cycle;
    issue_rd(40, line_on_port0(0), 0, 1);
    while (rn_log[0].size() < BEATS && cycle - start < 200) @(negedge i_clk);
    unloaded = rn_log[0][BEATS-1].cycle - start;
    wait_idle(200);

    // RN-I 8 stops draining and six reads fill its FIFO and the parking rows
    drain_on[8] = 1'b0;
    swap_beats[line_on_port0(3)] = 1'b1;
    beat_err[line_on_port0(4)] = '{ERR_OK, ERR_DERR};
    for (int k = 0; k < 6; k++) issue_rd(k, line_on_port0(1 + k), 8, 16 + k);
    rn_log[0].delete();
    start = cycle;
    issue_rd(20, line_on_port0(10), 0, 2);
    while (rn_log[0].size() < BEATS && cycle - start < 500) @(negedge i_clk);
    check(rn_log[0].size() == BEATS, "read of RN-F 0 did not complete while RN-I 8 was stalled");
    fast_done = rn_log[0][BEATS-1].cycle - start;
    $display("    unloaded %0d cycles, behind a stalled requester %0d cycles", unloaded, fast_done);
    check(fast_done <= 2 * unloaded,
          $sformatf("read took %0d cycles behind 12 parked beats, unloaded %0d", fast_done, unloaded));
    check(find_evt(rd_evt_log, 20, MEM_EVT_RD_DONE) >= 0, "no RD_DONE for the fast read");
    check(rn_log[8].size() == 0, "stalled requester received beats");
    check(dat_stall[0] == 0, $sformatf("SN-F data stalled %0d cycles", dat_stall[0]));

    // Release: every parked beat arrives, in SN-F order per read, with its data
    repeat (20) @(negedge i_clk);
    drain_on[8] = 1'b1;
    wait_idle(500);
    check(rn_log[8].size() == 6 * BEATS, $sformatf("%0d beats of 12 reached RN-I 8", rn_log[8].size()));
    for (int i = 0; i < rn_log[8].size(); i++) begin
      kh_dat_flit_t f;
      int           k;
      f = rn_log[8][i].flit;
      k = int'(f.txn_id) - 16;
      line = line_on_port0(1 + k);
      check(k >= 0 && k < 6, $sformatf("beat with TxnID %0d", f.txn_id));
      check(f.opcode == DAT_COMP_DATA && f.tgt_id == 4'd8 && f.dbid == kh_txn_id_t'(k)
            && f.resp.state == CS_UC, $sformatf("header of beat %0d", i));
      check(f.data == pattern(int'(line), int'(f.data_id)), $sformatf("data of read %0d beat %0d", k, f.data_id));
      if (k == 3 && f.data_id == 1) begin
        check(f.resp_err == ERR_DERR && f.poison == '1, "DERR beat not carried with full poison");
      end else begin
        check(f.resp_err == ERR_OK, $sformatf("read %0d beat %0d RespErr %0d", k, f.data_id, f.resp_err));
        check(f.poison == POISON_W'(f.data_id == 1 ? 4'b0010 : 4'b0000), "poison not carried");
      end
      order.push_back(k * 2 + int'(f.data_id));
    end
    for (int k = 0; k < 6; k++) begin
      int first;
      int second;
      first  = -1;
      second = -1;
      foreach (order[i]) begin
        if (order[i] / 2 == k) begin
          if (first < 0) first = order[i] % 2;
          else second = order[i] % 2;
        end
      end
      check(first == ((k == 2) ? 1 : 0) && second == 1 - first,
            $sformatf("read %0d beats left in order %0d, %0d", k, first, second));
      check(find_evt(rd_evt_log, k, MEM_EVT_RD_DONE) >= 0, $sformatf("no RD_DONE for read %0d", k));
    end
    begin
      int i;
      i = find_evt(rd_evt_log, 3, MEM_EVT_RD_DONE);
      if (i >= 0) check(rd_evt_log[i].evt.resp_err == ERR_DERR, "RD_DONE of the DERR read not DERR");
    end
    check(egress_overflow == 0, "a beat was sent to a full egress FIFO");
  endtask

  // A requester that takes a beat every third cycle keeps beats parked, and
  // the beats of the other requester still leave at the pace they arrive
  task automatic case_park_rate();
    int start;
    int last;
    int total;

    begin_test("park_rate");
    drain_slow[0] = 1'b1;
    start = cycle;
    for (int k = 0; k < 16; k++) issue_rd(k, line_on_port0(20 + k), (k % 4 == 3) ? 1 : 0, k);
    wait_idle(1000);
    while (rn_log[0].size() + rn_log[1].size() < 32 && cycle - start < 1000) @(negedge i_clk);
    total = rn_log[0].size() + rn_log[1].size();
    check(total == 32, $sformatf("%0d beats of 32 delivered", total));
    last = 0;
    for (int i = 0; i < rn_log[1].size(); i++) begin
      if (rn_log[1][i].cycle > last) last = rn_log[1][i].cycle;
    end
    $display("    last of 8 beats of the fast requester %0d cycles after the first request",
             last - start);
    // Requests take two cycles each and the last read of RN 1 is the 16th
    check(last - start <= 2 * 16 + SN_LAT + 8, $sformatf("fast requester done after %0d cycles", last - start));
    check(dat_stall[0] == 0, "SN-F data stalled");
    for (int k = 0; k < 16; k++) begin
      check(find_evt(rd_evt_log, k, MEM_EVT_RD_DONE) >= 0, $sformatf("no RD_DONE for read %0d", k));
    end
  endtask

  // Random speculative reads on both ports, decided late, confirmed or
  // cancelled, beside writes, with a stalling request channel and slow
  // requesters. Every confirmed read ends in its two beats or a drop.
  task automatic case_random(input int reads);
    typedef enum {
      CTX_IDLE, CTX_SPEC, CTX_CONFIRMED, CTX_CANCELLED
    } ctx_state_e;
    localparam int READ_CTXS = 20;
    ctx_state_e state  [READ_CTXS];
    int         issued [READ_CTXS];
    int         rn_of  [READ_CTXS];
    int         beats_seen;
    int         dropped;
    int         done;
    int         cancelled;
    int         confirmed;
    int         pending_dec [$];
    int         write_ctx;

    begin_test($sformatf("random_%0d", reads));
    sn_req_stall = 1'b1;
    sn_jitter    = 1'b1;
    for (int c = 0; c < READ_CTXS; c++) state[c] = CTX_IDLE;
    write_ctx = 0;
    dropped = 0;
    done = 0;
    cancelled = 0;
    confirmed = 0;

    for (int k = 0; k < reads; k++) begin
      int c;
      int tries;
      // Slow requesters come and go
      drain_on = NUM_RN'($urandom) | NUM_RN'(16'h00FF);
      drain_slow = NUM_RN'($urandom);

      // A free context, or wait for one
      c = -1;
      tries = 0;
      while (c < 0 && tries < 2000) begin
        for (int i = 0; i < READ_CTXS; i++) begin
          if (state[i] == CTX_IDLE && c < 0) c = i;
        end
        if (c < 0) begin
          @(negedge i_clk);
          tries++;
        end
        // Decide some outstanding reads
        if (pending_dec.size() != 0 && $urandom_range(0, 2) == 0) begin
          int d;
          int pick;
          pick = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(0, pending_dec.size() - 1);
          d = pending_dec[pick];
          pending_dec.delete(pick);
          @(negedge i_clk);
          dec_valid  = 1'b1;
          dec        = '0;
          dec.ctx    = kh_ctx_t'(d);
          dec.action = ($urandom_range(0, 3) == 0) ? DEC_CANCEL : DEC_CONFIRM;
          dec.resp   = '{pass_dirty: 1'b0, state: CS_SC};
          state[d]   = (dec.action == DEC_CANCEL) ? CTX_CANCELLED : CTX_CONFIRMED;
          if (dec.action == DEC_CANCEL) cancelled++;
          else confirmed++;
          @(negedge i_clk);
          dec_valid = 1'b0;
        end
        // Retire what has finished
        for (int i = 0; i < READ_CTXS; i++) begin
          int r;
          r = find_evt(rd_evt_log, i, MEM_EVT_RD_DONE);
          if (r >= 0 && state[i] == CTX_CONFIRMED) begin
            rd_evt_log.delete(r);
            state[i] = CTX_IDLE;
            done++;
          end
          r = find_evt(rd_evt_log, i, MEM_EVT_RD_DROPPED);
          if (r >= 0 && state[i] == CTX_CONFIRMED) begin
            // The flow asks again with a decided read
            rd_evt_log.delete(r);
            dropped++;
            issue_rd(i, line_on_port0(200 + i), rn_of[i], i);
          end
          if (state[i] == CTX_CANCELLED && cycle - issued[i] > 200) state[i] = CTX_IDLE;
        end
      end
      check(c >= 0, "no context became free");
      if (c < 0) break;

      // A speculative read to either port
      rn_of[c] = $urandom_range(0, NUM_RN - 1);
      @(negedge i_clk);
      rd_valid    = 1'b1;
      rd          = '0;
      rd.ctx      = kh_ctx_t'(c);
      rd.line     = kh_line_t'(32'h2000 + $urandom_range(0, 511));
      rd.mode     = RD_SPEC;
      rd.port     = RN_W'(rn_of[c]);
      rd.txn_id   = kh_txn_id_t'(c);
      forever begin
        @(posedge i_clk);
        if (rd_ready) break;
      end
      @(negedge i_clk);
      rd_valid  = 1'b0;
      state[c]  = CTX_SPEC;
      issued[c] = cycle;
      // Some reads are decided at once, while still queued for the SN-F
      if ($urandom_range(0, 2) == 0) pending_dec.push_front(c);
      else pending_dec.push_back(c);

      // Now and then a write
      if ($urandom_range(0, 5) == 0) begin
        kh_mem_wr_t w;
        int         wc;
        wc = 20 + (write_ctx % 8);
        write_ctx++;
        free_valid = 1'b1;
        free_ctx   = kh_ctx_t'(wc);
        @(negedge i_clk);
        free_valid = 1'b0;
        alloc_bufs(wc, 1);
        for (int b = 0; b < BEATS; b++) rn_data(9, wc, DAT_NCB_WR_DATA, b, pattern(wc, b), '1, '0);
        w      = '0;
        w.ctx  = kh_ctx_t'(wc);
        w.line = kh_line_t'(32'h3000 + $urandom_range(0, 511));
        w.full = 1'b1;
        issue_wr(w);
      end
    end

    // Decide the rest and let everything finish
    while (pending_dec.size() != 0) begin
      int d;
      d = pending_dec.pop_front();
      @(negedge i_clk);
      dec_valid  = 1'b1;
      dec        = '0;
      dec.ctx    = kh_ctx_t'(d);
      dec.action = DEC_CONFIRM;
      state[d]   = CTX_CONFIRMED;
      confirmed++;
      @(negedge i_clk);
      dec_valid = 1'b0;
    end
    drain_on   = '1;
    drain_slow = '0;
    for (int t = 0; t < 3000; t++) begin
      bit open;
      open = 1'b0;
      for (int i = 0; i < READ_CTXS; i++) begin
        int r;
        r = find_evt(rd_evt_log, i, MEM_EVT_RD_DONE);
        if (r >= 0 && state[i] == CTX_CONFIRMED) begin
          rd_evt_log.delete(r);
          state[i] = CTX_IDLE;
          done++;
        end
        r = find_evt(rd_evt_log, i, MEM_EVT_RD_DROPPED);
        if (r >= 0 && state[i] == CTX_CONFIRMED) begin
          rd_evt_log.delete(r);
          dropped++;
          issue_rd(i, line_on_port0(200 + i), rn_of[i], i);
        end
        if (state[i] == CTX_CONFIRMED) open = 1'b1;
      end
      if (!open && !mem_busy) break;
      @(negedge i_clk);
    end
    for (int i = 0; i < READ_CTXS; i++) begin
      check(state[i] != CTX_CONFIRMED, $sformatf("confirmed read of context %0d never completed", i));
    end
    beats_seen = 0;
    for (int n = 0; n < NUM_RN; n++) beats_seen += rn_log[n].size();
    $display("    %0d confirmed, %0d cancelled, %0d completed, %0d dropped and asked again, %0d beats",
             confirmed, cancelled, done, dropped, beats_seen);
    check(done == confirmed, $sformatf("%0d of %0d confirmed reads completed", done, confirmed));
    check(beats_seen == 2 * done, $sformatf("%0d beats for %0d completed reads", beats_seen, done));
    check_settled();
  endtask

  // Far AtomicLoad: request fields, TxnData from the TxnData buffer, CompData I
  task automatic case_far_atomic_load();
    kh_mem_wr_t             req;
    kh_line_t               line;
    logic [BE_W-1:0]        be;
    int                     i;
    kh_req_flit_t           f;

    begin_test("far_atomic_load");
    line = line_on_port0(5);
    be   = BE_W'(32'h0000_FF00);
    atomic_txn_data(1, 9, 900, be, '0);
    beat_err[line] = '{ERR_OK, ERR_DERR};

    req        = far_atomic(9, line, REQ_ATOMIC_LOAD, AMO_SMAX, 3, 8, 1, 8'h55);
    req.endian = 1'b1;
    issue_wr(req);
    wait_idle(400);

    check(req_log[0].size() == 1, "atomic not sent to SN-F 0");
    if (req_log[0].size() == 1) begin
      f = req_log[0][0].flit;
      check(f.opcode == REQ_ATOMIC_LOAD && f.amo_op == AMO_SMAX && f.size == 3'd3 && f.endian
            && f.addr == {line, 6'd8} && !f.snoopable && !f.allow_retry && f.src_id == NODE_HN,
            "atomic request fields");
    end
    check(wdata_log[0].size() == BEATS, $sformatf("%0d TxnData beats sent", wdata_log[0].size()));
    for (int k = 0; k < wdata_log[0].size(); k++) begin
      kh_dat_flit_t w;
      w = wdata_log[0][k];
      check(w.opcode == DAT_NCB_WR_DATA && w.tgt_id == kh_sn_node(1'b0) && w.txn_id == SN_DBID_BASE,
            "TxnData header");
      check(w.be == (w.data_id == 0 ? be : '0), $sformatf("TxnData beat %0d byte enables", w.data_id));
      if (w.data_id == 0) check(same_bytes(w.data, pattern(900, 0), be), "TxnData beat 0 data");
    end
    check(rn_log[1].size() == BEATS, $sformatf("%0d CompData beats to the requester", rn_log[1].size()));
    for (int k = 0; k < rn_log[1].size(); k++) begin
      kh_dat_flit_t d;
      d = rn_log[1][k].flit;
      check(d.opcode == DAT_COMP_DATA && d.txn_id == 8'h55 && d.dbid == 8'd9 && d.resp == '0
            && d.home_nid == NODE_HN, "CompData header");
      check(d.data == pattern(int'(line) + 7, int'(d.data_id)), "CompData carries the SN-F data");
      check(d.resp_err == (d.data_id == 1 ? ERR_DERR : ERR_OK), "CompData RespErr");
    end
    i = find_evt(rd_evt_log, 9, MEM_EVT_AMO_DATA);
    check(i >= 0, "no AMO_DATA event");
    if (i >= 0) check(rd_evt_log[i].evt.resp_err == ERR_DERR, "AMO_DATA RespErr");
    check(wr_evt_log.size() == 0, "an atomic with data raised a write event");
    check(find_evt(rd_evt_log, 9, MEM_EVT_RD_DONE) < 0, "atomic reported as a read");
  endtask

  // An error on the SN-F's DBIDResp of a far atomic reaches the requester
  task automatic case_far_atomic_dbid_error();
    kh_mem_wr_t req;

    begin_test("far_atomic_dbid_error");
    atomic_txn_data(5, 12, 1200, 32'hF0, '0);
    req = far_atomic(12, line_on_port0(8), REQ_ATOMIC_SWAP, AMO_ADD, 2, 4, 5, 8'h66);
    dbid_err[req.line] = ERR_NDERR;
    issue_wr(req);
    wait_idle(400);
    check(rn_log[5].size() == BEATS, "CompData of the AtomicSwap not delivered");
    for (int k = 0; k < rn_log[5].size(); k++) begin
      check(rn_log[5][k].flit.resp_err == ERR_NDERR, "DBIDResp error not carried on CompData");
      check(rn_log[5][k].flit.poison == POISON_W'(rn_log[5][k].flit.data_id == 1 ? 4'b0010 : 4'b0000),
            "NDERR changed the poison");
    end
    check(find_evt(rd_evt_log, 12, MEM_EVT_AMO_DATA) >= 0, "no AMO_DATA event");
  endtask

  // Far AtomicStore: the SN-F's Comp is a write completion, no data returns
  task automatic case_far_atomic_store();
    kh_mem_wr_t req;

    begin_test("far_atomic_store");
    atomic_txn_data(2, 11, 1100, '0, 32'hF);
    req = far_atomic(11, line_on_port0(6), REQ_ATOMIC_STORE, AMO_ADD, 2, 32, 2, 8'h21);
    issue_wr(req);
    wait_idle(400);
    check(req_log[0].size() == 1 && req_log[0][0].flit.opcode == REQ_ATOMIC_STORE
          && req_log[0][0].flit.addr[LINE_OFS_W-1:0] == 6'd32 && req_log[0][0].flit.size == 3'd2,
          "AtomicStore request");
    check(wdata_log[0].size() == BEATS, "TxnData of the AtomicStore not sent");
    check(find_evt(wr_evt_log, 11, MEM_EVT_WR_COMP) >= 0, "no WR_COMP for the AtomicStore");
    check(rn_log[2].size() == 0, "data sent for an AtomicStore");
    check(rd_evt_log.size() == 0, "read event for an AtomicStore");
  endtask

  // Three buffers: requester write data, snoop data, atomic unit reads and writes
  task automatic case_atomic_buffers();
    kh_mem_wr_t wreq;
    int         accepted;

    begin_test("atomic_buffers");
    alloc_send(13, 3, 4);
    for (int b = 0; b < BEATS; b++) rn_data(0, 13, DAT_SNP_RESP_DATA, b, pattern(1300, b), '1, '0);
    for (int b = 0; b < BEATS; b++) rn_data(3, 13, DAT_NCB_WR_DATA, b, pattern(1301, b), '1, b == 1 ? 4'b1000 : '0);
    repeat (4) @(negedge i_clk);

    // Reads back to back, data one cycle after each is taken
    @(negedge i_clk);
    amo_rd_valid = 1'b1;
    amo_rd       = '{ctx: 13, sel: BUF_SEL_INITIAL, beat: 1'b1};
    forever begin
      @(posedge i_clk);
      if (amo_rd_ready) break;
    end
    @(negedge i_clk);
    amo_rd = '{ctx: 13, sel: BUF_SEL_TXN, beat: 1'b1};
    forever begin
      @(posedge i_clk);
      if (amo_rd_ready) break;
    end
    @(negedge i_clk);
    amo_rd_valid = 1'b0;
    repeat (3) @(negedge i_clk);
    check(amo_rd_accept.size() == 2 && amo_data_log.size() == 2, "atomic reads not answered once each");
    if (amo_data_log.size() == 2 && amo_rd_accept.size() == 2) begin
      check(amo_data_log[0].cycle == amo_rd_accept[0] + 1 && amo_data_log[1].cycle == amo_rd_accept[1] + 1,
            "read data not one cycle after the request");
      check(amo_data_log[0].beat.data == pattern(1300, 1) && amo_data_log[0].beat.poison == '0,
            "InitialData beat 1");
      check(amo_data_log[1].beat.data == pattern(1301, 1) && amo_data_log[1].beat.poison == 4'b1000,
            "TxnData beat 1");
    end

    // InitialData to the requester, NewData to memory
    for (int b = 0; b < BEATS; b++) amo_write(13, BUF_SEL_NEW, b, pattern(1302, b), b == 0 ? 4'b0001 : '0);
    repeat (4) @(negedge i_clk);
    send_line(13, 4, 8'h33);
    repeat (10) @(negedge i_clk);
    check(buf_log.size() == BEATS, $sformatf("%0d InitialData beats sent", buf_log.size()));
    foreach (buf_log[k]) begin
      kh_dat_flit_t d;
      d = buf_log[k].flit;
      check(d.data == pattern(1300, int'(d.data_id)) && d.tgt_id == 4'd4 && d.txn_id == 8'h33
            && d.poison == '0, "InitialData to the requester");
    end

    wreq      = '0;
    wreq.ctx  = 13;
    wreq.line = line_on_port0(7);
    wreq.full = 1'b1;
    wreq.sel  = BUF_SEL_NEW;
    issue_wr(wreq);
    wait_idle(400);
    accepted = 0;
    for (int k = 0; k < wdata_log[0].size(); k++) begin
      kh_dat_flit_t w;
      w = wdata_log[0][k];
      check(w.be == '1 && w.data == pattern(1302, int'(w.data_id)), "NewData written to memory");
      accepted++;
    end
    check(accepted == BEATS, "NewData not written to memory");
    check(req_log[0].size() == 1 && req_log[0][0].flit.opcode == REQ_WRITE_NO_SNP_FULL, "write request");
  endtask

  // ---------------------------------------------------------------------------
  // Held DAT credits
  // ---------------------------------------------------------------------------

  task automatic alloc_try(input int ctx, input int count, input int port, input bit reserve,
                           input bit send_flag, output bit granted);
    @(negedge i_clk);
    alloc_valid       = 1'b1;
    alloc             = '0;
    alloc.ctx         = kh_ctx_t'(ctx);
    alloc.count       = 2'(count);
    alloc.use_reserve = reserve;
    alloc.send        = send_flag;
    alloc.port        = RN_W'(port);
    #0.5;
    granted = alloc_gnt;
    @(negedge i_clk);
    alloc_valid = 1'b0;
  endtask

  function automatic int gnt_cycle(input int ctx);
    foreach (gnt_log[i]) if (gnt_log[i].ctx == ctx) return gnt_log[i].cycle;
    return -1;
  endfunction

  // Line-buffer beats pushed for a context, named by their DBID
  function automatic int pushed_for(input int ctx);
    int count;
    count = 0;
    foreach (buf_log[k]) if (int'(buf_log[k].flit.dbid) == ctx) count++;
    return count;
  endfunction

  // A send allocation takes its port's credits with a one-cycle pulse in the
  // cycle after its grant. Allocations without send take none, whether from
  // the reserve or not, and neither does a refused send allocation.
  task automatic case_credit_take();
    bit granted;

    begin_test("credit_take");
    alloc_send(1, 1, 3);
    alloc_bufs(2, 1);
    alloc_try(3, 1, 7, 1'b0, 1'b0, granted);
    check(granted, "allocation without send refused");

    // Grants of two ports in consecutive cycles
    @(negedge i_clk);
    alloc_valid = 1'b1;
    alloc       = '{ctx: kh_ctx_t'(4), count: 2'd1, use_reserve: 1'b0, send: 1'b1, port: RN_W'(0)};
    @(negedge i_clk);
    alloc       = '{ctx: kh_ctx_t'(5), count: 2'd1, use_reserve: 1'b0, send: 1'b1,
                    port: RN_W'(NUM_RN - 1)};
    @(negedge i_clk);
    alloc_valid = 1'b0;
    repeat (3) @(negedge i_clk);

    check(take_log.size() == 3, $sformatf("%0d takes for three send allocations", take_log.size()));
    if (take_log.size() == 3) begin
      check(take_log[0].port == 3 && take_log[0].cycle == gnt_cycle(1) + 1,
            "take of port 3 not in the cycle after its grant");
      check(take_log[1].port == 0 && take_log[1].cycle == gnt_cycle(4) + 1,
            "take of port 0 not in the cycle after its grant");
      check(take_log[2].port == NUM_RN - 1 && take_log[2].cycle == gnt_cycle(5) + 1,
            "take of the last port not in the cycle after its grant");
      check(take_log[2].cycle == take_log[1].cycle + 1, "takes of consecutive grants not consecutive");
    end
    check(owed_of(1) == BEATS && owed_of(2) == 0 && owed_of(3) == 0,
          $sformatf("owed counts %0d %0d %0d after the grants", owed_of(1), owed_of(2), owed_of(3)));

    // 28 buffers in use leave only the reserve, which a send allocation
    // outside it cannot take, while a CopyBack still can
    for (int c = 10; c < 17; c++) alloc_bufs(c, 3);
    alloc_bufs(17, 1);
    alloc_bufs(18, 1);
    take_log.delete();
    for (int k = 0; k < 4; k++) begin
      alloc_try(20, 1, 9, 1'b0, 1'b1, granted);
      check(!granted, "send allocation granted from the reserve");
    end
    alloc_try(19, 1, 9, 1'b1, 1'b0, granted);
    check(granted, "CopyBack refused the reserve");
    repeat (3) @(negedge i_clk);
    check(take_log.size() == 0, "take for a refused or reserve allocation");

    // Three freed buffers let the send allocation in, with its take
    free_bufs(10);
    alloc_try(20, 1, 9, 1'b0, 1'b1, granted);
    check(granted, "send allocation refused with room outside the reserve");
    repeat (3) @(negedge i_clk);
    check(take_log.size() == 1 && take_log[0].port == 9 && take_log[0].cycle == gnt_cycle(20) + 1,
          "take of the allocation granted after a free");
    check(back_log.size() == 0, "credits handed back by flows that held none");
  endtask

  // The owed count falls with each beat pushed to the requester, and a free
  // hands back what is left two cycles later, once: two beats when nothing
  // was sent, none after a whole line, and one after a line cut after its
  // first beat, which no flow does but the count must follow
  task automatic case_credit_back();
    int start;
    int bad;

    begin_test("credit_back");

    // Nothing sent
    alloc_send(1, 1, 2);
    repeat (3) @(negedge i_clk);
    check(owed_of(1) == BEATS, $sformatf("owed %0d after the grant", owed_of(1)));
    free_bufs(1);
    repeat (6) @(negedge i_clk);
    check(back_log.size() == 1, $sformatf("%0d hand-backs for one free", back_log.size()));
    if (back_log.size() == 1) begin
      check(back_log[0].port == 2 && back_log[0].count == BEATS
            && back_log[0].cycle == free_cycle(1) + 2,
            $sformatf("hand-back of port %0d count %0d at %0d, free at %0d", back_log[0].port,
                      back_log[0].count, back_log[0].cycle, free_cycle(1)));
    end

    // Whole line sent, followed beat by beat
    back_log.delete();
    alloc_send(2, 1, 5);
    for (int b = 0; b < BEATS; b++) rn_data(0, 2, DAT_SNP_RESP_DATA, b, pattern(2200, b), '1, '0);
    repeat (4) @(negedge i_clk);
    send_line(2, 5, 8'h52);
    bad   = 0;
    start = cycle;
    while (cycle - start < 12) begin
      if (owed_of(2) != BEATS - pushed_for(2)) bad++;
      @(negedge i_clk);
    end
    check(pushed_for(2) == BEATS, $sformatf("%0d beats of the line sent", pushed_for(2)));
    check(bad == 0, $sformatf("owed count off the beats sent in %0d cycles", bad));
    check(owed_of(2) == 0, "credits still owed after the whole line");
    free_bufs(2);
    repeat (6) @(negedge i_clk);
    check(back_log.size() == 0, "credits handed back after the whole line was sent");

    // One beat sent: a line of another context fills the held port's egress,
    // and one cycle of draining lets exactly one beat of this line in
    alloc_send(3, 1, 8);
    alloc_send(4, 1, 8);
    for (int b = 0; b < BEATS; b++) begin
      rn_data(0, 3, DAT_SNP_RESP_DATA, b, pattern(2300, b), '1, '0);
      rn_data(1, 4, DAT_SNP_RESP_DATA, b, pattern(2400, b), '1, '0);
    end
    repeat (4) @(negedge i_clk);
    buf_rn_hold[8] = 1'b1;
    send_line(3, 8, 8'h53);
    repeat (8) @(negedge i_clk);
    send_line(4, 8, 8'h54);
    repeat (8) @(negedge i_clk);
    check(pushed_for(3) == BEATS && pushed_for(4) == 0, "held egress not filled by the first line");
    buf_rn_hold[8] = 1'b0;
    @(negedge i_clk);
    buf_rn_hold[8] = 1'b1;
    repeat (8) @(negedge i_clk);
    check(pushed_for(4) == 1, $sformatf("%0d beats of the cut line sent", pushed_for(4)));
    check(owed_of(4) == 1, $sformatf("owed %0d after one beat", owed_of(4)));
    free_bufs(4);
    repeat (6) @(negedge i_clk);
    check(back_log.size() == 1, $sformatf("%0d hand-backs for the cut line", back_log.size()));
    if (back_log.size() == 1) begin
      check(back_log[0].port == 8 && back_log[0].count == 1 && back_log[0].cycle == free_cycle(4) + 2,
            "hand-back of the cut line");
    end
    free_bufs(3);
    repeat (10) @(negedge i_clk);
    check(back_log.size() == 1, "second hand-back after the frees");
  endtask

  // An atomic takes credits once for its three buffers, and only its
  // InitialData buffer owes them
  task automatic case_atomic_credit();
    int owing;
    int owing_initial;

    begin_test("atomic_credit");
    alloc_send(6, 3, 10);
    repeat (3) @(negedge i_clk);
    check(take_log.size() == 1 && take_log[0].port == 10, $sformatf("%0d takes for one atomic",
                                                                    take_log.size()));
    owing = 0;
    owing_initial = 0;
    for (int b = 0; b < NUM_DBUF; b++) begin
      if (u_dbuf.used_r[b] && u_dbuf.buf_ctx_r[b] == kh_ctx_t'(6) && u_dbuf.owed_r[b] != '0) begin
        owing++;
        if (u_dbuf.buf_sel_r[b] == BUF_SEL_INITIAL && u_dbuf.owed_r[b] == BEATS) owing_initial++;
      end
    end
    check(owing == 1 && owing_initial == 1, "credits not owed by the InitialData buffer alone");

    for (int b = 0; b < BEATS; b++) rn_data(0, 6, DAT_SNP_RESP_DATA, b, pattern(2600, b), '1, '0);
    for (int b = 0; b < BEATS; b++) rn_data(10, 6, DAT_NCB_WR_DATA, b, pattern(2601, b), '1, '0);
    for (int b = 0; b < BEATS; b++) amo_write(6, BUF_SEL_NEW, b, pattern(2602, b), '0);
    repeat (4) @(negedge i_clk);
    send_line(6, 10, 8'h66);
    repeat (10) @(negedge i_clk);
    check(pushed_for(6) == BEATS && owed_of(6) == 0, "InitialData not sent against its credits");
    foreach (buf_log[k]) begin
      check(buf_log[k].flit.data == pattern(2600, int'(buf_log[k].flit.data_id)),
            "beat sent is not the InitialData");
    end
    free_bufs(6);

    // A second atomic that sends nothing hands back both credits, once
    alloc_send(7, 3, 10);
    repeat (3) @(negedge i_clk);
    free_bufs(7);
    repeat (12) @(negedge i_clk);
    check(take_log.size() == 2, $sformatf("%0d takes for two atomics", take_log.size()));
    check(back_log.size() == 1, $sformatf("%0d hand-backs for two atomics", back_log.size()));
    if (back_log.size() == 1) begin
      check(back_log[0].port == 10 && back_log[0].count == BEATS
            && back_log[0].cycle == free_cycle(7) + 2, "hand-back of the atomic that sent nothing");
    end
  endtask

  // The merge registers keep a context's last beat after the context is freed.
  // Its buffers are then handed out one at a time, all as InitialData, so the
  // kept match names two buffers of the beat's place while no beat is in the
  // stage. The second grant finds the TxnData row of the old context still
  // full. Neither line may take levels from the other.
  task automatic case_stale_match();
    begin_test("stale_match");
    alloc_bufs(21, 3);
    amo_write(21, BUF_SEL_TXN, 0, pattern(2100, 0), '0);
    amo_write(21, BUF_SEL_INITIAL, 0, pattern(2101, 0), '0);
    repeat (4) @(negedge i_clk);
    free_valid = 1'b1;
    free_ctx   = kh_ctx_t'(21);
    @(negedge i_clk);
    free_valid = 1'b0;
    alloc_bufs(22, 1);
    alloc_bufs(23, 1);
    repeat (4) @(negedge i_clk);

    // Snoop data must still win over the empty levels of both new lines
    rn_data(0, 22, DAT_SNP_RESP_DATA, 0, pattern(2200, 0), '1, '0);
    rn_data(0, 23, DAT_SNP_RESP_DATA, 0, pattern(2300, 0), '1, '0);
    repeat (4) @(negedge i_clk);
    for (int c = 22; c <= 23; c++) begin
      amo_data_log.delete();
      @(negedge i_clk);
      amo_rd_valid = 1'b1;
      amo_rd       = '{ctx: kh_ctx_t'(c), sel: BUF_SEL_INITIAL, beat: 1'b0};
      forever begin
        @(posedge i_clk);
        if (amo_rd_ready) break;
      end
      @(negedge i_clk);
      amo_rd_valid = 1'b0;
      repeat (2) @(negedge i_clk);
      check(amo_data_log.size() == 1, $sformatf("context %0d read not answered once", c));
      if (amo_data_log.size() == 1) begin
        check(amo_data_log[0].beat.data == pattern(c * 100, 0) && amo_data_log[0].beat.poison == '0,
              $sformatf("context %0d snoop data not taken", c));
      end
    end
  endtask

  // A requester whose egress is held stops only its own lines: its queue
  // fills and its room drops, and lines to another requester still leave
  task automatic send_line(input int ctx, input int port, input int txn);
    @(negedge i_clk);
    send_valid  = 1'b1;
    send        = '0;
    send.ctx    = kh_ctx_t'(ctx);
    send.sel    = BUF_SEL_INITIAL;
    send.port   = RN_W'(port);
    send.txn_id = kh_txn_id_t'(txn);
    forever begin
      @(posedge i_clk);
      if (send_ready) break;
    end
    @(negedge i_clk);
    send_valid = 1'b0;
  endtask

  task automatic case_held_requester();
    int held;
    int other;

    begin_test("held_requester");
    for (int c = 0; c < 4; c++) begin
      alloc_send(20 + c, 1, c < 3 ? 4 : 5);
      for (int b = 0; b < BEATS; b++) rn_data(0, 20 + c, DAT_SNP_RESP_DATA, b, pattern(1400 + c, b), '1, '0);
    end
    repeat (4) @(negedge i_clk);

    buf_rn_hold[4] = 1'b1;
    send_line(20, 4, 8'h40);
    send_line(21, 4, 8'h41);
    send_line(22, 4, 8'h42);
    repeat (6) @(negedge i_clk);
    check(!send_room[4], "room of a held requester with a full queue");
    check(send_room[5], "room of an idle requester");

    send_line(23, 5, 8'h50);
    repeat (8) @(negedge i_clk);
    held = 0;
    other = 0;
    foreach (buf_log[k]) begin
      if (buf_log[k].flit.tgt_id == 4'd4) held++;
      if (buf_log[k].flit.tgt_id == 4'd5) begin
        other++;
        check(buf_log[k].flit.data == pattern(1403, int'(buf_log[k].flit.data_id))
              && buf_log[k].flit.txn_id == 8'h50, "line to the other requester");
      end
    end
    check(held == DMT_DEPTH, $sformatf("%0d beats reached the held requester's FIFO", held));
    check(other == BEATS, $sformatf("%0d beats reached the other requester past a held one", other));

    buf_rn_hold[4] = 1'b0;
    repeat (20) @(negedge i_clk);
    held = 0;
    foreach (buf_log[k]) if (buf_log[k].flit.tgt_id == 4'd4) held++;
    check(held == 3 * BEATS, $sformatf("%0d beats to the released requester", held));
    check(send_room[4], "room of a released requester");
  endtask

  // ---------------------------------------------------------------------------
  // Snoop data in a line written to memory
  // ---------------------------------------------------------------------------

  logic [DATA_W-1:0]   want_data  [BEATS];
  logic [BE_W-1:0]     want_be    [BEATS];
  logic [POISON_W-1:0] want_poison[BEATS];

  // The buffer of a context is written to a line of SN-F port 0 and checked
  // against want_data, want_be and want_poison
  task automatic write_and_check(input int ctx, input kh_buf_sel_e sel, input int n, input bit full);
    kh_mem_wr_t w;

    w      = '0;
    w.ctx  = kh_ctx_t'(ctx);
    w.line = line_on_port0(n);
    w.full = full;
    w.sel  = sel;
    issue_wr(w);
    wait_idle(400);
    check(req_log[0].size() == 1 && req_log[0][0].flit.opcode ==
          (full ? REQ_WRITE_NO_SNP_FULL : REQ_WRITE_NO_SNP_PTL), "write request");
    check(wdata_log[0].size() == BEATS, $sformatf("%0d beats written", wdata_log[0].size()));
    for (int k = 0; k < wdata_log[0].size(); k++) begin
      kh_dat_flit_t f;
      int           b;
      f = wdata_log[0][k];
      b = int'(f.data_id);
      check(f.be == want_be[b], $sformatf("beat %0d be %h, expected %h", b, f.be, want_be[b]));
      check(f.poison == want_poison[b],
            $sformatf("beat %0d poison %b, expected %b", b, f.poison, want_poison[b]));
      check(same_bytes(f.data, want_data[b], want_be[b]), $sformatf("beat %0d data", b));
    end
  endtask

  // Clean snoop data is discarded by a partial write, whichever arrives first.
  // Only the requester's bytes are written, with the requester's poison, and
  // a DERR or poison on the clean data reaches no chunk. Chunks 0 and 1 of
  // beat 1 mix requester bytes with clean bytes, and the requester poisons
  // chunk 1 and chunk 2, which holds none of its bytes.
  task automatic case_clean_snoop_ptl();
    for (int kind = 0; kind < 4; kind++) begin
      bit                  snoop_first;
      bit                  derr;
      int                  ctx;
      kh_resp_err_e        snoop_err;
      logic [POISON_W-1:0] snoop_poison;

      snoop_first  = (kind % 2) == 0;
      derr         = kind < 2;
      ctx          = 22 + kind;
      snoop_err    = derr ? ERR_DERR : ERR_OK;
      snoop_poison = derr ? '0 : '1;
      begin_test($sformatf("clean_snoop_ptl_%s_%s", snoop_first ? "snoop_first" : "requester_first",
                           derr ? "derr" : "poison"));
      alloc_bufs(ctx, 1);
      if (snoop_first) begin
        for (int b = 0; b < BEATS; b++) begin
          snp_data(0, ctx, DAT_SNP_RESP_DATA, b, pattern(3000, b), 1'b0, snoop_err, snoop_poison);
        end
      end
      rn_data(9, ctx, DAT_NCB_WR_DATA, 1, pattern(3001, 1), 32'h0000_E96D, 4'b0110);
      rn_data(9, ctx, DAT_NCB_WR_DATA, 0, pattern(3001, 0), '0, '0);
      if (!snoop_first) begin
        for (int b = 0; b < BEATS; b++) begin
          snp_data(0, ctx, DAT_SNP_RESP_DATA, b, pattern(3000, b), 1'b0, snoop_err, snoop_poison);
        end
      end
      want_data   = '{pattern(3001, 0), pattern(3001, 1)};
      want_be     = '{'0, 32'h0000_E96D};
      want_poison = '{'0, 4'b0010};
      write_and_check(ctx, BUF_SEL_INITIAL, 40 + kind, 1'b0);
    end
  endtask

  // Passed-dirty snoop data is merged under the requester's bytes and the
  // line written whole. Its DERR poisons every chunk it contributes to, and
  // a chunk the requester wholly overwrites is clean.
  task automatic case_dirty_snoop_merge();
    for (int order = 0; order < 2; order++) begin
      int ctx;
      ctx = 26 + order;
      begin_test(order == 0 ? "dirty_snoop_merge_snoop_first" : "dirty_snoop_merge_requester_first");
      alloc_bufs(ctx, 1);
      if (order == 0) begin
        for (int b = 0; b < BEATS; b++) snp_data(0, ctx, DAT_SNP_RESP_DATA, b, pattern(3200, b), 1'b1, ERR_DERR, '0);
      end
      rn_data(9, ctx, DAT_NCB_WR_DATA, 0, pattern(3201, 0), 32'h0000_0FFF, '0);
      rn_data(9, ctx, DAT_NCB_WR_DATA, 1, pattern(3201, 1), '0, '0);
      if (order == 1) begin
        for (int b = 0; b < BEATS; b++) snp_data(0, ctx, DAT_SNP_RESP_DATA, b, pattern(3200, b), 1'b1, ERR_DERR, '0);
      end
      want_data[0] = pattern(3201, 0);
      want_data[0][DATA_W-1:96] = pattern(3200, 0) >> 96;
      want_data[1] = pattern(3200, 1);
      want_be      = '{'1, '1};
      want_poison  = '{4'b1110, 4'b1111};
      write_and_check(ctx, BUF_SEL_INITIAL, 44 + order, 1'b1);
    end

    // Data passed back with a forward is written as it came
    begin_test("dirty_forward_write");
    alloc_bufs(28, 1);
    for (int b = 0; b < BEATS; b++) begin
      snp_data(0, 28, DAT_SNP_RESP_DATA_FWDED, b, pattern(3400, b), 1'b1, ERR_OK, b == 1 ? 4'b0100 : '0);
    end
    want_data   = '{pattern(3400, 0), pattern(3400, 1)};
    want_be     = '{'1, '1};
    want_poison = '{'0, 4'b0100};
    write_and_check(28, BUF_SEL_INITIAL, 46, 1'b1);
  endtask

  // Clean snoop data still serves as the line sent to a requester and as an
  // atomic's InitialData, and there its DERR poisons every chunk
  task automatic case_clean_snoop_as_data();
    begin_test("clean_snoop_as_data");
    alloc_send(29, 1, 6);
    for (int b = 0; b < BEATS; b++) snp_data(0, 29, DAT_SNP_RESP_DATA, b, pattern(3500, b), 1'b0, ERR_DERR, '0);
    repeat (4) @(negedge i_clk);
    send_line(29, 6, 8'h35);
    repeat (10) @(negedge i_clk);
    check(buf_log.size() == BEATS, $sformatf("%0d beats sent", buf_log.size()));
    foreach (buf_log[k]) begin
      kh_dat_flit_t d;
      d = buf_log[k].flit;
      check(d.data == pattern(3500, int'(d.data_id)) && d.poison == '1 && d.txn_id == 8'h35,
            $sformatf("beat %0d to the requester", d.data_id));
    end

    alloc_bufs(30, 3);
    for (int b = 0; b < BEATS; b++) snp_data(1, 30, DAT_SNP_RESP_DATA, b, pattern(3600, b), 1'b0, ERR_DERR, '0);
    repeat (4) @(negedge i_clk);
    amo_data_log.delete();
    @(negedge i_clk);
    amo_rd_valid = 1'b1;
    amo_rd       = '{ctx: 30, sel: BUF_SEL_INITIAL, beat: 1'b1};
    forever begin
      @(posedge i_clk);
      if (amo_rd_ready) break;
    end
    @(negedge i_clk);
    amo_rd_valid = 1'b0;
    repeat (2) @(negedge i_clk);
    check(amo_data_log.size() == 1, "InitialData read not answered once");
    if (amo_data_log.size() == 1) begin
      check(amo_data_log[0].beat.data == pattern(3600, 1) && amo_data_log[0].beat.poison == '1,
            "InitialData from clean snoop data");
    end

    // NewData computed from it is written whole, with the poison it is given
    for (int b = 0; b < BEATS; b++) amo_write(30, BUF_SEL_NEW, b, pattern(3601, b), b == 1 ? 4'b1001 : '0);
    repeat (4) @(negedge i_clk);
    want_data   = '{pattern(3601, 0), pattern(3601, 1)};
    want_be     = '{'1, '1};
    want_poison = '{'0, 4'b1001};
    write_and_check(30, BUF_SEL_NEW, 48, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Request register cases
  // ---------------------------------------------------------------------------

  task automatic issue_spec(input int ctx, input kh_line_t line, input int rn, input int txn);
    @(negedge i_clk);
    rd_valid  = 1'b1;
    rd        = '0;
    rd.ctx    = kh_ctx_t'(ctx);
    rd.line   = line;
    rd.mode   = RD_SPEC;
    rd.port   = RN_W'(rn);
    rd.txn_id = kh_txn_id_t'(txn);
    forever begin
      @(posedge i_clk);
      if (rd_ready) break;
    end
    @(negedge i_clk);
    rd_valid = 1'b0;
  endtask

  task automatic issue_dec(input int ctx, input kh_rd_dec_e action, input kh_cstate_e state);
    @(negedge i_clk);
    dec_valid  = 1'b1;
    dec        = '0;
    dec.ctx    = kh_ctx_t'(ctx);
    dec.action = action;
    dec.resp   = '{pass_dirty: 1'b0, state: state};
    @(negedge i_clk);
    dec_valid = 1'b0;
  endtask

  function automatic int requests_for(input int p, input kh_line_t line);
    int count;
    count = 0;
    foreach (req_log[p][i]) begin
      if (req_log[p][i].flit.opcode == REQ_READ_NO_SNP
          && req_log[p][i].flit.addr[PA_W-1:LINE_OFS_W] == line) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int events_for(input int ctx);
    int count;
    count = 0;
    foreach (rd_evt_log[i]) if (int'(rd_evt_log[i].evt.ctx) == ctx) count++;
    return count;
  endfunction

  // A decision that reaches the request register while its read waits there
  // for a slot is applied to that read. A cancelled read leaves without being
  // sent, and a confirmed one is sent once, when a slot frees, and delivered.
  task automatic case_decision_overtakes();
    localparam int FILL = SN_SLOTS - SN_WR_RESERVE;
    kh_line_t line_cancel;
    kh_line_t line_confirm;

    begin_test("decision_overtakes");
    line_cancel  = line_on_port0(100);
    line_confirm = line_on_port0(101);

    // Undecided reads take every read slot of port 0
    for (int k = 0; k < FILL; k++) issue_spec(k, line_on_port0(60 + k), 1, k);
    repeat (SN_LAT + 4) @(negedge i_clk);

    // Cancelled while waiting
    issue_spec(30, line_cancel, 2, 30);
    check(!rd_ready, "read with no slot left the request register");
    issue_dec(30, DEC_CANCEL, CS_I);
    issue_spec(31, line_confirm, 2, 31);

    // Confirmed while waiting, then idle cycles before a slot frees
    issue_dec(31, DEC_CONFIRM, CS_SC);
    repeat (10) @(negedge i_clk);
    check(requests_for(0, line_confirm) == 0, "read sent with no slot free");
    check(!rd_ready, "waiting read left the request register");

    for (int k = 0; k < FILL; k++) issue_dec(k, DEC_CANCEL, CS_I);
    wait_idle(300);
    repeat (20) @(negedge i_clk);

    check(requests_for(0, line_cancel) == 0, "read cancelled in the request register was sent");
    check(requests_for(0, line_confirm) == 1,
          $sformatf("confirmed read sent %0d times", requests_for(0, line_confirm)));
    check(rn_log[2].size() == BEATS,
          $sformatf("%0d beats of the confirmed read", rn_log[2].size()));
    foreach (rn_log[2][i]) begin
      kh_dat_flit_t f;
      f = rn_log[2][i].flit;
      check(f.opcode == DAT_COMP_DATA && f.txn_id == 8'd31 && f.dbid == 8'd31
            && f.resp.state == CS_SC && f.data == pattern(int'(line_confirm), int'(f.data_id)),
            $sformatf("beat %0d of the confirmed read", i));
    end
    check(events_for(31) == 1 && find_evt(rd_evt_log, 31, MEM_EVT_RD_DONE) >= 0,
          "confirmed read not completed exactly once");
    check(events_for(30) == 0, "event for the cancelled read");
    check(rn_log[1].size() == 0, "beats of cancelled reads delivered");
  endtask

  // One read and nothing after it: the read is sent exactly once. The
  // requester takes its beats only after the port has gone idle, and its room
  // must come back for the next read.
  task automatic case_single_read_idle();
    kh_line_t line;

    begin_test("single_read_idle");
    line = line_on_port0(110);
    drain_on[3] = 1'b0;
    issue_rd(5, line, 3, 9);
    repeat (SN_LAT + 40) @(negedge i_clk);

    check(req_log[0].size() == 1 && requests_for(0, line) == 1,
          $sformatf("%0d requests for one read", req_log[0].size()));
    check(req_log[1].size() == 0, "request on the other port");
    check(egress_q[0][3].size() == BEATS, "beats of the read not in the requester's FIFO");
    check(events_for(5) == 1 && find_evt(rd_evt_log, 5, MEM_EVT_RD_DONE) >= 0,
          "read not completed exactly once");
    check(!mem_busy, "memory requester busy after a single read");

    drain_on[3] = 1'b1;
    repeat (8) @(negedge i_clk);
    check(rn_log[3].size() == BEATS, "beats not taken by the requester");
    issue_rd(6, line_on_port0(111), 3, 10);
    repeat (SN_LAT + 12) @(negedge i_clk);
    check(req_log[0].size() == 2, $sformatf("%0d requests for two reads", req_log[0].size()));
    check(rn_log[3].size() == 2 * BEATS, "second read not delivered after the requester drained");
    foreach (rn_log[3][i]) begin
      kh_dat_flit_t f;
      int           k;
      f = rn_log[3][i].flit;
      k = i / BEATS;
      check(f.txn_id == kh_txn_id_t'(9 + k)
            && f.data == pattern(int'(line_on_port0(110 + k)), int'(f.data_id)),
            $sformatf("beat %0d to the requester", i));
    end
    check(!mem_busy, "memory requester busy after two reads");
  endtask

  // ---------------------------------------------------------------------------
  // Whole lines and reclaim
  // ---------------------------------------------------------------------------

  // Lines in a requester's log leave whole: the two beats of each line are
  // next to each other, each line arrives once, with its own data
  task automatic check_whole_lines(input int rn, input int first_txn, input int count,
                                   input int line_base);
    int seen [int];
    check(rn_log[rn].size() == BEATS * count,
          $sformatf("%0d beats of %0d reached requester %0d", rn_log[rn].size(), BEATS * count, rn));
    for (int i = 0; i + 1 < rn_log[rn].size(); i += 2) begin
      kh_dat_flit_t a;
      kh_dat_flit_t b;
      int           k;
      a = rn_log[rn][i].flit;
      b = rn_log[rn][i+1].flit;
      k = int'(a.txn_id) - first_txn;
      check(a.txn_id == b.txn_id && a.data_id != b.data_id,
            $sformatf("beats %0d and %0d of requester %0d are not one line", i, i + 1, rn));
      check(k >= 0 && k < count && !seen.exists(k), $sformatf("line with TxnID %0d", a.txn_id));
      seen[k] = 1;
      check(a.data == pattern(int'(line_on_port0(line_base + k)), int'(a.data_id))
            && b.data == pattern(int'(line_on_port0(line_base + k)), int'(b.data_id)),
            $sformatf("data of line %0d", k));
    end
  endtask

  // A first beat waits while its requester has a line half sent on the
  // port, so the lines of one requester enter its FIFO one after another
  task automatic case_whole_lines();
    begin_test("whole_lines");
    drain_on[3] = 1'b0;
    issue_rd(1, line_on_port0(60), 3, 0);
    repeat (SN_LAT + 8) @(negedge i_clk);
    check(egress_q[0][3].size() == BEATS, "first line not in the requester's FIFO");
    issue_rd(2, line_on_port0(61), 3, 1);
    issue_rd(3, line_on_port0(62), 3, 2);
    repeat (SN_LAT + 8) @(negedge i_clk);
    check(egress_q[0][3].size() == BEATS, "beat sent to a full FIFO");

    // One beat taken: a first beat enters and its line is half sent
    drain_on[3] = 1'b1;
    @(negedge i_clk);
    drain_on[3] = 1'b0;
    repeat (12) @(negedge i_clk);
    check(rn_log[3].size() == 1, $sformatf("%0d beats taken in one cycle", rn_log[3].size()));
    check(egress_q[0][3].size() == BEATS,
          $sformatf("%0d beats in the FIFO, no first beat took the free place", egress_q[0][3].size()));
    check(u_mem.g_port[0].u_port.slot_parked != '0, "no line parked");

    // Another beat taken: the half-sent line's second beat takes the place,
    // not the first beat of the third line
    drain_on[3] = 1'b1;
    @(negedge i_clk);
    drain_on[3] = 1'b0;
    repeat (12) @(negedge i_clk);
    check(egress_q[0][3].size() == BEATS, $sformatf("%0d beats in the FIFO after a second take",
                                                   egress_q[0][3].size()));
    if (egress_q[0][3].size() == BEATS) begin
      check(egress_q[0][3][0].txn_id == egress_q[0][3][1].txn_id,
            "a first beat entered beside a half-sent line");
    end

    drain_on[3] = 1'b1;
    wait_idle(300);
    check_whole_lines(3, 0, 3, 60);
    for (int c = 1; c <= 3; c++) begin
      check(find_evt(rd_evt_log, c, MEM_EVT_RD_DONE) >= 0, $sformatf("no RD_DONE for read %0d", c));
    end
    check(egress_overflow == 0, "a beat was sent to a full egress FIFO");
  endtask

  // A requester that withholds its credits fills every read slot of the port
  // with parked lines. A read of another requester then waits, the lowest
  // stuck line is reclaimed, and the read takes its slot at once.
  task automatic case_starved_reclaim();
    localparam int PARKED = SN_SLOTS - SN_WR_RESERVE;
    localparam int WAIT_CTX = PARKED + 1;
    int       start;
    int       sent;
    int       drop;
    int       drop_ctx;
    int       drop_slot;
    int       drops;
    kh_line_t line;

    begin_test("starved_reclaim");
    drain_on[8] = 1'b0;

    // The first line fills the FIFO, the next ones fill the read slots
    for (int k = 0; k <= PARKED; k++) issue_rd(k, line_on_port0(40 + k), 8, 16 + k);
    repeat (SN_LAT + 8) @(negedge i_clk);
    check(!u_mem.g_port[0].u_port.o_rd_room, "read slots not full of parked lines");
    check(rn_log[8].size() == 0 && egress_q[0][8].size() == BEATS, "withheld beats left the FIFO");
    check(find_evt(rd_evt_log, 1, MEM_EVT_RD_DROPPED) < 0 && rd_evt_log.size() == 1,
          "line dropped with no request waiting");

    // A read of RN-F 0 waits for a slot
    line  = line_on_port0(100);
    start = cycle;
    issue_rd(WAIT_CTX, line, 0, 3);
    sent = -1;
    while (sent < 0 && cycle - start < 200) begin
      foreach (req_log[0][i]) begin
        if (req_log[0][i].flit.addr[PA_W-1:LINE_OFS_W] == line) sent = i;
      end
      if (sent < 0) @(negedge i_clk);
    end
    check(sent >= 0, "waiting read never sent to the SN-F");
    if (sent >= 0) begin
      $display("    waiting read sent %0d cycles after it was issued", req_log[0][sent].cycle - start);
      check(req_log[0][sent].cycle - start <= 8,
            $sformatf("waiting read sent after %0d cycles", req_log[0][sent].cycle - start));
    end

    // One line reclaimed, of the withholding requester, in the slot reused
    drops = 0;
    drop = -1;
    foreach (rd_evt_log[i]) begin
      if (rd_evt_log[i].evt.kind == MEM_EVT_RD_DROPPED) begin
        drops++;
        drop = i;
      end
    end
    check(drops == 1, $sformatf("%0d lines reclaimed for one waiting read", drops));
    drop_ctx = (drop >= 0) ? int'(rd_evt_log[drop].evt.ctx) : -1;
    check(drop_ctx >= 1 && drop_ctx <= PARKED, $sformatf("RD_DROPPED for context %0d", drop_ctx));
    drop_slot = -1;
    if (drop_ctx >= 1) begin
      foreach (req_log[0][i]) begin
        if (req_log[0][i].flit.addr[PA_W-1:LINE_OFS_W] == line_on_port0(40 + drop_ctx)) begin
          drop_slot = int'(req_log[0][i].flit.txn_id);
        end
      end
    end
    if (sent >= 0) begin
      check(drop_slot >= 0 && int'(req_log[0][sent].flit.txn_id) == drop_slot,
            $sformatf("waiting read took slot %0d, reclaimed slot %0d",
                      req_log[0][sent].flit.txn_id, drop_slot));
    end
    repeat (SN_LAT + 8) @(negedge i_clk);
    check(rn_log[0].size() == BEATS && find_evt(rd_evt_log, WAIT_CTX, MEM_EVT_RD_DONE) >= 0,
          "waiting read not delivered");
    check(dat_stall[0] == 0, "SN-F data stalled");

    // The flow reads the dropped line again, and the requester takes
    // every line once
    if (drop_ctx >= 1) issue_rd(drop_ctx, line_on_port0(40 + drop_ctx), 8, 16 + drop_ctx);
    repeat (SN_LAT + 8) @(negedge i_clk);
    drain_on[8] = 1'b1;
    wait_idle(600);
    check_whole_lines(8, 16, PARKED + 1, 40);
    for (int k = 0; k <= PARKED; k++) begin
      check(find_evt(rd_evt_log, k, MEM_EVT_RD_DONE) >= 0, $sformatf("no RD_DONE for read %0d", k));
    end
    check_settled();
  endtask

  // Far data atomic flags: up from the cycle after the request is presented
  // until its AMO_DATA event, its CompData leaving as a whole line behind a
  // read beat in the FIFO. An AtomicStore raises no flag.
  task automatic case_amo_busy();
    kh_mem_wr_t req;
    int         present;
    int         evt;
    int         first_high;
    int         last_high;
    bit         gap;
    bit         other;

    begin_test("amo_busy");
    drain_on[1] = 1'b0;
    issue_rd(3, line_on_port0(70), 1, 2);
    repeat (SN_LAT + 8) @(negedge i_clk);
    drain_on[1] = 1'b1;
    @(negedge i_clk);
    drain_on[1] = 1'b0;

    atomic_txn_data(1, 9, 900, '1, '1);
    req = far_atomic(9, line_on_port0(71), REQ_ATOMIC_LOAD, AMO_ADD, 3, 0, 1, 8'h31);
    check(amo_busy == '0, "flag up before the atomic");
    issue_wr(req);
    repeat (SN_LAT + 20) @(negedge i_clk);
    check(egress_q[0][1].size() == BEATS, "CompData's first beat did not take the free place");
    check(amo_busy == NUM_RN'(1) << 1, $sformatf("flags %h while the CompData is parked", amo_busy));
    drain_on[1] = 1'b1;
    wait_idle(300);
    repeat (4) @(negedge i_clk);

    check(rn_log[1].size() == 2 * BEATS, $sformatf("%0d beats to RN-F 1", rn_log[1].size()));
    if (rn_log[1].size() == 2 * BEATS) begin
      check(rn_log[1][0].flit.txn_id == 8'd2 && rn_log[1][1].flit.txn_id == 8'd2
            && rn_log[1][2].flit.txn_id == 8'h31 && rn_log[1][3].flit.txn_id == 8'h31,
            "read line and CompData not each whole, in FIFO order");
    end
    present = (amo_present.size() != 0) ? amo_present[0] : -1;
    evt = find_evt(rd_evt_log, 9, MEM_EVT_AMO_DATA);
    check(present >= 0 && evt >= 0, "atomic not presented or no AMO_DATA");
    first_high = -1;
    last_high = -1;
    gap = 1'b0;
    other = 1'b0;
    foreach (amo_flag_log[i]) begin
      if (amo_flag_log[i].flags[1]) begin
        if (first_high < 0) first_high = amo_flag_log[i].cycle;
        else if (amo_flag_log[i].cycle != last_high + 1) gap = 1'b1;
        last_high = amo_flag_log[i].cycle;
      end
      if ((amo_flag_log[i].flags & ~(NUM_RN'(1) << 1)) != '0) other = 1'b1;
    end
    if (present >= 0 && evt >= 0) begin
      $display("    presented %0d, flag %0d to %0d, AMO_DATA %0d", present, first_high, last_high,
               rd_evt_log[evt].cycle);
      check(first_high == present + 1, $sformatf("flag rose at %0d for an atomic presented at %0d",
                                                 first_high, present));
      check(!gap, "flag fell while the atomic was held");
      check(last_high >= rd_evt_log[evt].cycle - 1 && last_high <= rd_evt_log[evt].cycle + 1,
            $sformatf("flag fell after %0d for AMO_DATA at %0d", last_high, rd_evt_log[evt].cycle));
    end
    check(!other, "flag of another requester");

    // AtomicStore: no data returns, no flag
    atomic_txn_data(2, 11, 1100, '1, '1);
    req = far_atomic(11, line_on_port0(72), REQ_ATOMIC_STORE, AMO_ADD, 3, 0, 2, 8'h31);
    amo_flag_log.delete();
    issue_wr(req);
    wait_idle(300);
    check(find_evt(wr_evt_log, 11, MEM_EVT_WR_COMP) >= 0, "no WR_COMP for the AtomicStore");
    foreach (amo_flag_log[i]) other = other || (amo_flag_log[i].flags != '0);
    check(!other, "flag raised for an AtomicStore");
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    test_name = "";
    i_rst_n   = 1'b0;
    fork
      begin
        case_slow_requester();
        case_park_rate();
        case_far_atomic_load();
        case_far_atomic_store();
        case_far_atomic_dbid_error();
        case_atomic_buffers();
        case_stale_match();
        case_credit_take();
        case_credit_back();
        case_atomic_credit();
        case_held_requester();
        case_clean_snoop_ptl();
        case_dirty_snoop_merge();
        case_clean_snoop_as_data();
        case_decision_overtakes();
        case_single_read_idle();
        case_whole_lines();
        case_starved_reclaim();
        case_amo_busy();
        case_random(150);
        begin_test("");
      end
      begin
        repeat (TIMEOUT * 10) @(posedge i_clk);
        fails++;
        $display("FAIL: time-out");
      end
    join_any

    // A case cut off by the time-out counts as failed
    if (test_name != "") begin
      tests_run++;
      tests_failed++;
    end
    $display("memory unit testbench: %0d checks, %0d failed", checks, fails);
    if (fails == 0) $display("%0d passed, 0 failed", tests_run);
    else $display("%0d passed, %0d failed", tests_run - tests_failed, tests_failed);
    $finish;
  end

endmodule
