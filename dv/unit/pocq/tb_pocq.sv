// =============================================================================
// tb_pocq.sv  Unit testbench of the tracker with behavioural neighbours
// =============================================================================

module tb_pocq;

  import kh_pkg::*;

  localparam int SF_LAT  = 2;
  localparam int SNP_LAT = 4;
  localparam int MEM_LAT = 6;
  localparam int WR_LAT  = 5;
  localparam int AMO_LAT = 4;
  localparam int TIMEOUT = 3000;
  localparam int CRD_DEFAULT = 16;

  logic i_clk = 1'b0;
  logic i_rst_n;
  int   cycle;

  always #1 i_clk = ~i_clk;

  always @(posedge i_clk) cycle <= i_rst_n ? cycle + 1 : 0;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic [1:0]                  alloc_valid;
  kh_alloc_t [1:0]             alloc;
  logic [TRK_W:0]              free_cnt;
  logic [TRK_W:0]              low_cnt;
  logic [TRK_W:0]              closing_cnt;
  logic [SF_BANKS-1:0]         sf_lkup_valid;
  kh_sf_lkup_t [SF_BANKS-1:0]  sf_lkup;
  logic [SF_BANKS-1:0]         sf_lkup_ready;
  logic [SF_BANKS-1:0]         sf_res_valid;
  kh_sf_res_t [SF_BANKS-1:0]   sf_res;
  logic                        sf_victim_valid;
  kh_sf_victim_t               sf_victim;
  logic [NUM_VB-1:0]           vb_busy;
  logic [NUM_VB-1:0]           vb_used;
  logic                        vb_free_valid;
  logic [VB_W-1:0]             vb_free;
  logic                        mem_rd_valid;
  kh_mem_rd_t                  mem_rd;
  logic                        mem_rd_ready;
  logic                        mem_dec_valid;
  kh_mem_dec_t                 mem_dec;
  logic                        mem_wr_valid;
  kh_mem_wr_t                  mem_wr;
  logic                        mem_wr_ready;
  logic [NUM_SNF-1:0]          mem_rd_evt_valid;
  kh_mem_evt_t [NUM_SNF-1:0]   mem_rd_evt;
  logic [NUM_SNF-1:0]          mem_wr_evt_valid;
  kh_mem_evt_t [NUM_SNF-1:0]   mem_wr_evt;
  logic                        snp_req_valid;
  kh_snp_req_t                 snp_req;
  logic                        snp_req_ready;
  logic                        snp_done_valid;
  kh_snp_done_t                snp_done;
  logic [NUM_RN-1:0]           fwd_pop;
  assign fwd_pop = '0;
  logic                        buf_alloc_valid;
  kh_buf_alloc_t               buf_alloc;
  logic                        buf_alloc_gnt;
  logic [NUM_RN-1:0]           buf_crd_room;
  logic                        buf_free_valid;
  kh_ctx_t                     buf_free_ctx;
  logic                        buf_send_valid;
  kh_buf_send_t                buf_send;
  logic                        buf_send_ready;
  logic [NUM_RN-1:0]           buf_send_room;
  logic [NUM_RN-1:0]           amo_busy;
  kh_rnf_vec_t                 snp_pending;
  logic                        shared_cg_en;
  logic                        dat_evt_valid;
  kh_dat_evt_t                 dat_evt;
  logic                        sent_evt_valid;
  kh_sent_evt_t                sent_evt;
  logic [NUM_RN-1:0]           rsp_out_valid;
  kh_rsp_flit_t [NUM_RN-1:0]   rsp_out;
  logic [NUM_RN-1:0]           rsp_out_ready;
  logic [NUM_RN-1:0]           rsp_in_valid;
  kh_rsp_flit_t [NUM_RN-1:0]   rsp_in;
  logic                        amo_req_valid;
  kh_amo_req_t                 amo_req;
  logic [NUM_TRK-1:0]          amo_visible;
  logic                        amo_done_valid;
  kh_ctx_t                     amo_done_ctx;
  logic                        excl_req_valid;
  kh_excl_req_t                excl_req;
  logic                        excl_set;
  logic                        excl_done_valid;
  kh_excl_done_t               excl_done;
  logic                        excl_any;
  logic                        busy;
  logic [NUM_CTX-1:0]          entry_cg_en;
  logic [NUM_TRK-1:0]          entry_valid;
  logic [NUM_TRK-1:0]          lkup_req;
  logic                        err_valid;
  kh_err_evt_t                 err;

  kh_pocq u_dut (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_alloc_valid      (alloc_valid),
    .i_alloc            (alloc),
    .o_free_cnt         (free_cnt),
    .o_low_cnt          (low_cnt),
    .o_closing_cnt      (closing_cnt),
    .o_sf_lkup_valid    (sf_lkup_valid),
    .o_sf_lkup          (sf_lkup),
    .i_sf_lkup_ready    (sf_lkup_ready),
    .i_sf_res_valid     (sf_res_valid),
    .i_sf_res           (sf_res),
    .i_sf_victim_valid  (sf_victim_valid),
    .i_sf_victim        (sf_victim),
    .i_sf_victim_line_copy(sf_victim.line),
    .o_vb_busy          (vb_busy),
    .o_vb_used          (vb_used),
    .o_vb_free_valid    (vb_free_valid),
    .o_vb_free          (vb_free),
    .o_mem_rd_valid     (mem_rd_valid),
    .o_mem_rd           (mem_rd),
    .i_mem_rd_ready     (mem_rd_ready),
    .o_mem_dec_valid    (mem_dec_valid),
    .o_mem_dec          (mem_dec),
    .o_mem_wr_valid     (mem_wr_valid),
    .o_mem_wr           (mem_wr),
    .i_mem_wr_ready     (mem_wr_ready),
    .i_mem_rd_evt_valid (mem_rd_evt_valid),
    .i_mem_rd_evt       (mem_rd_evt),
    .i_mem_wr_evt_valid (mem_wr_evt_valid),
    .i_mem_wr_evt       (mem_wr_evt),
    .o_snp_req_valid    (snp_req_valid),
    .o_snp_req          (snp_req),
    .i_snp_req_ready    (snp_req_ready),
    .i_snp_done_valid   (snp_done_valid),
    .i_snp_done         (snp_done),
    .i_fwd_pop          (fwd_pop),
    .o_snp_pending      (snp_pending),
    .o_buf_alloc_valid  (buf_alloc_valid),
    .o_buf_alloc        (buf_alloc),
    .i_buf_alloc_gnt    (buf_alloc_gnt),
    .i_buf_crd_room     (buf_crd_room),
    .o_buf_free_valid   (buf_free_valid),
    .o_buf_free_ctx     (buf_free_ctx),
    .o_buf_send_valid   (buf_send_valid),
    .o_buf_send         (buf_send),
    .i_buf_send_ready   (buf_send_ready),
    .i_buf_send_room    (buf_send_room),
    .i_amo_busy         (amo_busy),
    .i_dat_evt_valid    (dat_evt_valid),
    .i_dat_evt          (dat_evt),
    .i_sent_evt_valid   (sent_evt_valid),
    .i_sent_evt         (sent_evt),
    .o_rsp_valid        (rsp_out_valid),
    .o_rsp_flit         (rsp_out),
    .i_rsp_ready        (rsp_out_ready),
    .i_rsp_valid        (rsp_in_valid),
    .i_rsp_flit         (rsp_in),
    .o_amo_req_valid    (amo_req_valid),
    .o_amo_req          (amo_req),
    .i_amo_req_ready    (1'b1),
    .i_amo_done_valid   (amo_done_valid),
    .i_amo_done_ctx     (amo_done_ctx),
    .o_amo_visible      (amo_visible),
    .o_excl_req_valid   (excl_req_valid),
    .o_excl_req         (excl_req),
    .o_excl_set         (excl_set),
    .i_excl_done_valid  (excl_done_valid),
    .i_excl_done        (excl_done),
    .i_excl_any         (excl_any),
    .o_busy             (busy),
    .o_cg_en            (shared_cg_en),
    .o_entry_cg_en      (entry_cg_en),
    .o_entry_valid      (entry_valid),
    .o_lkup_req         (lkup_req),
    .o_err_valid        (err_valid),
    .o_err              (err)
  );

  kh_rnf_vec_t connected;

  kh_excl u_excl (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_req_valid (excl_req_valid),
    .i_req       (excl_req),
    .i_req_set   (excl_set),
    .o_done_valid(excl_done_valid),
    .o_done      (excl_done),
    .i_connected (connected),
    .o_any_valid (excl_any)
  );

  // ---------------------------------------------------------------------------
  // Test knobs and bookkeeping
  // ---------------------------------------------------------------------------

  int fails;
  int checks;
  int seed;

  int  ready_pct;
  bit  auto_ack;
  bit  dat_stall;
  bit  done_stall;
  bit  sf_hold;
  bit  snp_stall;
  bit  send_stall;
  logic [NUM_RN-1:0] rsp_stall;
  int  wr_comp_lat;
  int  wr_sent_lat;
  int  mem_lat;

  typedef struct {
    kh_req_op_e op;
    int         port;
    kh_line_t   line;
    bit         ack;
    int         ctx;
    int         completions;
    int         alloc_cycle;
    kh_cstate_e state;
    bit         pass_dirty;
    bit         far;
  } txn_t;

  txn_t txns [int];

  // Snoop filter contents and forced outcomes, per line
  kh_rnf_vec_t sf_presence [kh_line_t];
  bit          sf_uniq [kh_line_t];
  bit          sf_damaged [kh_line_t];
  int          sf_replay [kh_line_t];
  int          sf_take [kh_line_t];
  bit          sf_swap_valid [kh_line_t];
  kh_sf_victim_t sf_swap [kh_line_t];
  bit          snp_got [kh_line_t];
  bit          snp_dirty [kh_line_t];
  kh_resp_err_e snp_err [kh_line_t];
  int          mem_drop [kh_line_t];
  bit          dat_hold [kh_line_t];
  bit          done_hold [kh_line_t];
  kh_resp_err_e mem_wr_err [kh_line_t];
  kh_resp_t    cb_resp [kh_line_t];

  typedef struct {int cyc; int ctx; kh_line_t line; kh_sf_op_e op; int bank;} lkup_log_t;
  typedef struct {int cyc; int ctx; kh_line_t line; kh_rd_mode_e mode; kh_cstate_e state;} rd_log_t;
  typedef struct {int cyc; int ctx; kh_rd_dec_e action; kh_cstate_e state;} dec_log_t;
  typedef struct {int cyc; int ctx; kh_line_t line; bit full;} wr_log_t;
  typedef struct {int cyc; int ctx; kh_line_t line; kh_snp_op_e op; kh_rnf_vec_t targets;} snp_log_t;
  typedef struct {int cyc; int ctx; bit reserve; int count; bit send; int port;} buf_log_t;
  typedef struct {int cyc; int ctx; kh_resp_t resp;} send_log_t;
  typedef struct {int cyc; int port; kh_rsp_flit_t flit;} rsp_log_t;
  typedef struct {int cyc; kh_err_evt_t evt;} err_log_t;
  typedef struct {int cyc; int vb;} vb_log_t;
  typedef struct {int cyc; int ctx; bit replay;} res_log_t;
  typedef struct {int cyc; int ctx;} ack_log_t;
  ack_log_t  ack_log [$];
  int        victim_cycles [$];
  bit        hold_ack [int];

  lkup_log_t lkup_log [$];
  rd_log_t   rd_log [$];
  dec_log_t  dec_log [$];
  wr_log_t   wr_log [$];
  snp_log_t  snp_log [$];
  buf_log_t  buf_log [$];
  int        free_log [$];
  int        free_cyc [$];
  int        free_at [int];
  send_log_t send_log [$];
  rsp_log_t  rsp_log [$];
  err_log_t  err_log [$];
  vb_log_t   vb_log [$];
  res_log_t  res_log [$];

  // A broken tracker fails every later check and floods the log with its
  // assertions until each test times out, so the run ends at this count
  localparam int MAX_FAILS = 20;

  task automatic check(input bit cond, input string msg);
    checks++;
    if (!cond) begin
      fails++;
      $display("FAIL [cycle %0d]: %s", cycle, msg);
      if (fails >= MAX_FAILS) $fatal(1, "pocq unit testbench: stopped after %0d failed checks", fails);
    end
  endtask

  function automatic kh_line_t line_of(input int n);
    return kh_line_t'(n);
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduled events
  // ---------------------------------------------------------------------------

  typedef enum {
    EV_SF_RES, EV_SNP_DONE, EV_RD_EVT, EV_WR_EVT, EV_SENT, EV_DAT, EV_ACK, EV_VICTIM, EV_AMO_DONE
  } ev_kind_e;

  typedef struct {
    int           due;
    ev_kind_e     kind;
    int           ctx;
    int           port;
    kh_line_t     line;
    kh_sf_lkup_t  lkup;
    kh_mem_evt_e  mem_kind;
    kh_resp_err_e err;
    bit           flag;
    kh_resp_t     resp;
    int           beat;
    kh_dat_op_e   dat_op;
    kh_sf_victim_t victim;
  } ev_t;

  ev_t events [$];

  function automatic void schedule(input ev_t ev);
    events.push_back(ev);
  endfunction

  // Context to transaction maps built from what the tracker shows
  int       ctx_txn [int];
  kh_line_t ctx_line [int];
  int       held_bufs;
  int       held_seen;
  bit       buf_held [int];
  int       buf_count [int];
  int       buf_send_port [int];
  int       crd_total [NUM_RN];
  int       crd_held [NUM_RN];
  int       send_last [NUM_RN];
  int       refused [$];
  bit       spec_open [int];
  bit       buf_resv [int];
  int       resv_held;
  int       amo_mem [NUM_RN];
  int       amo_port [int];
  int       amo_data_cyc [int];

  // ---------------------------------------------------------------------------
  // Neighbour models
  // ---------------------------------------------------------------------------

  function automatic kh_sf_res_t sf_lookup(input kh_sf_lkup_t lk);
    kh_sf_res_t  res;
    kh_rnf_vec_t self_bit;
    kh_rnf_vec_t pres;
    bit          uniq;
    res     = '0;
    res.ctx = lk.ctx;
    res.line = lk.line;
    res.carry = lk.carry;
    self_bit = lk.req_is_rnf ? kh_rnf_vec_t'(1) << lk.rnf : '0;
    if (sf_replay.exists(lk.line) && sf_replay[lk.line] > 0) begin
      sf_replay[lk.line]--;
      res.replay = 1'b1;
      return res;
    end
    if (sf_take.exists(lk.line)) begin
      res.took_back    = 1'b1;
      res.took_back_vb = VB_W'(sf_take[lk.line]);
      sf_take.delete(lk.line);
    end
    if (sf_damaged.exists(lk.line) && sf_damaged[lk.line]) begin
      res.presence = '1;
      res.uniq     = 1'b1;
      res.damaged  = 1'b1;
      sf_damaged.delete(lk.line);
      pres = '0;
      uniq = 1'b0;
    end else begin
      pres = sf_presence.exists(lk.line) ? sf_presence[lk.line] : '0;
      uniq = sf_uniq.exists(lk.line) ? sf_uniq[lk.line] : 1'b0;
      res.hit      = pres != '0;
      res.presence = pres;
      res.uniq     = uniq;
    end
    unique case (lk.op)
      SF_OP_READ_SHARED: begin
        if (pres == '0 || (uniq && pres == self_bit)) begin
          pres = self_bit;
          uniq = 1'b1;
        end else begin
          pres = pres | self_bit;
          uniq = 1'b0;
        end
      end
      SF_OP_READ_UNIQUE, SF_OP_MAKE_UNIQUE: begin
        pres = self_bit;
        uniq = 1'b1;
      end
      SF_OP_CLEAR_OWN:  pres = pres & ~self_bit;
      SF_OP_INVALIDATE: pres = '0;
      default: ;
    endcase
    sf_presence[lk.line] = pres;
    sf_uniq[lk.line]     = uniq;
    return res;
  endfunction

  // Drive inputs from registered models
  always @(posedge i_clk) begin
    ev_t keep [$];
    bit  bank_used [SF_BANKS];
    bit  snp_used;
    bit  rd_used [NUM_SNF];
    bit  wr_used [NUM_SNF];
    bit  sent_used;
    bit  dat_used;
    bit  ack_used [NUM_RN];
    bit  victim_used;
    bit  amo_used;

    keep.delete();
    sf_res_valid     <= '0;
    sf_victim_valid  <= 1'b0;
    snp_done_valid   <= 1'b0;
    mem_rd_evt_valid <= '0;
    mem_wr_evt_valid <= '0;
    sent_evt_valid   <= 1'b0;
    dat_evt_valid    <= 1'b0;
    rsp_in_valid     <= '0;
    amo_done_valid   <= 1'b0;
    if (!i_rst_n) begin
      events.delete();
    end else begin
      foreach (bank_used[b]) bank_used[b] = 1'b0;
      foreach (rd_used[s]) rd_used[s] = 1'b0;
      foreach (wr_used[s]) wr_used[s] = 1'b0;
      foreach (ack_used[p]) ack_used[p] = 1'b0;
      snp_used  = 1'b0;
      victim_used = 1'b0;
      amo_used  = 1'b0;
      sent_used = 1'b0;
      dat_used  = 1'b0;
      foreach (events[i]) begin
        ev_t ev;
        bit  done;
        ev   = events[i];
        done = 1'b0;
        if (ev.due <= cycle + 1) begin
          unique case (ev.kind)
            EV_SF_RES: begin
              int b;
              b = int'(kh_sf_bank(ev.lkup.line));
              if (!bank_used[b]) begin
                kh_sf_res_t res;
                bank_used[b] = 1'b1;
                res = sf_lookup(ev.lkup);
                sf_res_valid[b] <= 1'b1;
                sf_res[b]       <= res;
                if (!res.replay && sf_swap_valid.exists(ev.lkup.line)) begin
                  sf_victim_valid <= 1'b1;
                  sf_victim       <= sf_swap[ev.lkup.line];
                  victim_used = 1'b1;
                  sf_swap_valid.delete(ev.lkup.line);
                end
                done = 1'b1;
              end
            end
            EV_SNP_DONE: if (!snp_used && !done_stall && !done_hold.exists(ev.line)) begin
              snp_used = 1'b1;
              snp_done_valid      <= 1'b1;
              snp_done            <= '0;
              snp_done.ctx        <= kh_ctx_t'(ev.ctx);
              snp_done.got_data   <= ev.flag;
              snp_done.pass_dirty <= ev.resp.pass_dirty;
              snp_done.resp_err   <= ev.err;
              done = 1'b1;
            end
            EV_RD_EVT: begin
              int s;
              s = int'(kh_sn_port(ev.line));
              if (!rd_used[s]) begin
                rd_used[s] = 1'b1;
                mem_rd_evt_valid[s]   <= 1'b1;
                mem_rd_evt[s]          <= '0;
                mem_rd_evt[s].ctx      <= kh_ctx_t'(ev.ctx);
                mem_rd_evt[s].kind     <= ev.mem_kind;
                done = 1'b1;
                if (ev.mem_kind inside {MEM_EVT_RD_DONE, MEM_EVT_AMO_DATA} && !ev.flag &&
                    ctx_txn.exists(ev.ctx))
                  txns[ctx_txn[ev.ctx]].completions++;
                // The far atomic leaves the memory requester with its CompData
                if (ev.mem_kind == MEM_EVT_AMO_DATA && amo_port.exists(ev.ctx)) begin
                  amo_mem[amo_port[ev.ctx]]--;
                  amo_port.delete(ev.ctx);
                  amo_data_cyc[ev.ctx] = cycle + 1;
                end
              end
            end
            EV_WR_EVT: begin
              int s;
              s = int'(kh_sn_port(ev.line));
              if (!wr_used[s]) begin
                wr_used[s] = 1'b1;
                mem_wr_evt_valid[s]     <= 1'b1;
                mem_wr_evt[s]           <= '0;
                mem_wr_evt[s].ctx       <= kh_ctx_t'(ev.ctx);
                mem_wr_evt[s].kind      <= MEM_EVT_WR_COMP;
                mem_wr_evt[s].resp_err  <= ev.err;
                done = 1'b1;
              end
            end
            EV_SENT: if (!sent_used) begin
              sent_used = 1'b1;
              sent_evt_valid <= 1'b1;
              sent_evt.ctx   <= kh_ctx_t'(ev.ctx);
              sent_evt.dest  <= ev.flag ? SENT_TO_SN : SENT_TO_RN;
              done = 1'b1;
              if (!ev.flag && ctx_txn.exists(ev.ctx)) txns[ctx_txn[ev.ctx]].completions++;
            end
            EV_DAT: if (!dat_used && !dat_stall && !(ctx_txn.exists(ev.ctx) &&
                        dat_hold.exists(txns[ctx_txn[ev.ctx]].line))) begin
              dat_used = 1'b1;
              dat_evt_valid   <= 1'b1;
              dat_evt         <= '0;
              dat_evt.ctx     <= kh_ctx_t'(ev.ctx);
              dat_evt.opcode  <= ev.dat_op;
              dat_evt.resp    <= ev.resp;
              dat_evt.data_id <= BEAT_W'(ev.beat);
              done = 1'b1;
            end
            EV_ACK: if (!ack_used[ev.port]) begin
              ack_used[ev.port] = 1'b1;
              rsp_in_valid[ev.port]   <= 1'b1;
              rsp_in[ev.port]         <= '0;
              rsp_in[ev.port].opcode  <= RSP_COMP_ACK;
              rsp_in[ev.port].txn_id  <= kh_txn_id_t'(ev.ctx);
              rsp_in[ev.port].src_id  <= kh_node_id_t'(ev.port);
              ack_log.push_back('{cycle + 1, ev.ctx});
              done = 1'b1;
            end
            EV_VICTIM: if (!victim_used) begin
              victim_used = 1'b1;
              sf_victim_valid <= 1'b1;
              sf_victim       <= ev.victim;
              done = 1'b1;
            end
            EV_AMO_DONE: if (!amo_used) begin
              amo_used = 1'b1;
              amo_done_valid <= 1'b1;
              amo_done_ctx   <= kh_ctx_t'(ev.ctx);
              done = 1'b1;
            end
            default: ;
          endcase
        end
        if (!done) keep.push_back(ev);
      end
      events = keep;
    end
  end

  // Random readies
  always @(posedge i_clk) begin
    sf_lkup_ready  <= sf_hold ? '0 : {SF_BANKS{($urandom % 100) < ready_pct}};
    mem_rd_ready   <= ($urandom % 100) < ready_pct;
    mem_wr_ready   <= ($urandom % 100) < ready_pct;
    snp_req_ready  <= !snp_stall && (($urandom % 100) < ready_pct);
    buf_send_ready <= !send_stall && (($urandom % 100) < ready_pct);
    for (int p = 0; p < NUM_RN; p++) buf_send_room[p] <= ($urandom % 100) < ready_pct;
    for (int p = 0; p < NUM_RN; p++) begin
      rsp_out_ready[p] <= !rsp_stall[p] && (($urandom % 100) < ready_pct);
    end
  end

  // Line buffers as the real unit grants them: all or nothing, counting an
  // atomic's three, and keeping the reserve for the requests that may use
  // it. The grant reads the count as registered at the last edge, because
  // the monitor updates held_bufs at the edge itself and a gated register in
  // the tracker samples a delta later.
  assign buf_alloc_gnt = buf_alloc_valid && (NUM_DBUF - held_seen >= int'(buf_alloc.count) +
                                             (buf_alloc.use_reserve ? 0 : DBUF_RESERVE));

  // Send flag of each flow: reads through a buffer and near atomics that
  // return data. Victims never send.
  function automatic bit send_expected(input int c);
    kh_req_op_e op;
    if (c >= NUM_TRK || !ctx_txn.exists(c)) return 1'b0;
    op = txns[ctx_txn[c]].op;
    if (op inside {REQ_READ_ONCE, REQ_READ_CLEAN, REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY,
                   REQ_READ_UNIQUE}) return 1'b1;
    return (op inside {REQ_ATOMIC_LOAD, REQ_ATOMIC_SWAP, REQ_ATOMIC_COMPARE}) &&
           !txns[ctx_txn[c]].far;
  endfunction

  function automatic bit wants_ack(input int t);
    return !hold_ack.exists(t) && txns[t].ack && (kh_needs_comp_ack(txns[t].op) ||
           txns[t].op inside {REQ_READ_NO_SNP, REQ_READ_ONCE, REQ_READ_CLEAN,
                              REQ_READ_SHARED, REQ_READ_NOT_SHARED_DIRTY, REQ_READ_UNIQUE});
  endfunction

  // Observe tracker outputs
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      ev_t ev;
      // The context of a request is known from the allocation, before any of
      // its messages shows it
      for (int k = 0; k < 2; k++) begin
        if (alloc_valid[k]) ctx_txn[int'(u_dut.alloc_ctx[k])] = int'(alloc[k].req.txn_id);
      end
      // A victim's holders are pending from the cycle it arrives
      if (sf_victim_valid) begin
        check((sf_victim.presence & ~snp_pending) == '0, "victim presence not pending");
      end
      for (int b = 0; b < SF_BANKS; b++) begin
        if (sf_res_valid[b]) res_log.push_back('{cycle, int'(sf_res[b].ctx), sf_res[b].replay});
        // A node that a result counts stays pending until its snoop is taken
        if (sf_res_valid[b] && !sf_res[b].replay) begin
          check((sf_res[b].presence & ~snp_pending) == '0, "result presence not pending");
        end
        if (sf_lkup_valid[b] && sf_lkup_ready[b]) begin
          lkup_log.push_back('{cycle, int'(sf_lkup[b].ctx), sf_lkup[b].line, sf_lkup[b].op, b});
          check(kh_sf_bank(sf_lkup[b].line) == SF_BANK_W'(b), "lookup on the wrong bank");
          ev = '{default: 0};
          ev.due  = cycle + SF_LAT;
          ev.kind = EV_SF_RES;
          ev.lkup = sf_lkup[b];
          schedule(ev);
        end
      end
      if (mem_rd_valid && mem_rd_ready) begin
        rd_log.push_back('{cycle, int'(mem_rd.ctx), mem_rd.line, mem_rd.mode, mem_rd.resp.state});
        ctx_line[int'(mem_rd.ctx)] = mem_rd.line;
        ctx_txn[int'(mem_rd.ctx)]  = int'(mem_rd.txn_id);
        check(txns.exists(int'(mem_rd.txn_id)) &&
              txns[int'(mem_rd.txn_id)].port == int'(mem_rd.port), "read for the wrong requester");
        check(!(mem_rd.mode == RD_DMT && buf_held.exists(int'(mem_rd.ctx)) &&
                buf_held[int'(mem_rd.ctx)]), "DMT read while the buffer is held");
        if (mem_rd.mode == RD_SPEC) begin
          spec_open[int'(mem_rd.ctx)] = 1'b1;
        end else begin
          ev = '{default: 0};
          ev.due = cycle + mem_lat;
          ev.kind = EV_RD_EVT;
          ev.ctx = int'(mem_rd.ctx);
          ev.line = mem_rd.line;
          ev.mem_kind = MEM_EVT_RD_DONE;
          // An atomic's InitialData goes to its buffer, not the requester
          ev.flag = (mem_rd.mode == RD_BUF);
          schedule(ev);
          if (mem_rd.mode != RD_BUF && ctx_txn.exists(int'(mem_rd.ctx))) begin
            txns[ctx_txn[int'(mem_rd.ctx)]].state = mem_rd.resp.state;
            if (auto_ack && wants_ack(ctx_txn[int'(mem_rd.ctx)])) begin
              ev.kind = EV_ACK;
              ev.due  = cycle + mem_lat + 2;
              ev.port = txns[ctx_txn[int'(mem_rd.ctx)]].port;
              schedule(ev);
            end
          end
        end
      end
      if (mem_dec_valid) begin
        int c;
        c = int'(mem_dec.ctx);
        dec_log.push_back('{cycle, c, mem_dec.action, mem_dec.resp.state});
        check(spec_open.exists(c) && spec_open[c], "decision without an open speculative read");
        spec_open[c] = 1'b0;
        // DMT beats use only credits that no buffer holds. The decision
        // leaves its output register a cycle after its grant, which must
        // follow the free.
        check(!(mem_dec.action == DEC_CONFIRM && ((buf_held.exists(c) && buf_held[c]) ||
                                                  (free_at.exists(c) && free_at[c] >= cycle - 1))),
              "read confirmed while its buffer is held");
        if (mem_dec.action == DEC_TO_BUF) begin
          ev = '{default: 0};
          ev.kind = EV_RD_EVT;
          ev.ctx = c;
          ev.line = ctx_line[c];
          ev.due = cycle + mem_lat;
          ev.mem_kind = MEM_EVT_RD_DONE;
          ev.flag = 1'b1;
          schedule(ev);
        end
        if (mem_dec.action == DEC_CONFIRM) begin
          ev = '{default: 0};
          ev.kind = EV_RD_EVT;
          ev.ctx = c;
          ev.line = ctx_line[c];
          if (mem_drop.exists(ctx_line[c]) && mem_drop[ctx_line[c]] > 0) begin
            mem_drop[ctx_line[c]]--;
            ev.due = cycle + 1;
            ev.mem_kind = MEM_EVT_RD_DROPPED;
            schedule(ev);
          end else begin
            ev.due = cycle + mem_lat;
            ev.mem_kind = MEM_EVT_RD_DONE;
            schedule(ev);
            if (ctx_txn.exists(c)) begin
              txns[ctx_txn[c]].state = mem_dec.resp.state;
              if (auto_ack && wants_ack(ctx_txn[c])) begin
                ev.kind = EV_ACK;
                ev.due  = cycle + mem_lat + 2;
                ev.port = txns[ctx_txn[c]].port;
                schedule(ev);
              end
            end
          end
        end
      end
      if (mem_wr_valid && mem_wr_ready) begin
        int c;
        c = int'(mem_wr.ctx);
        wr_log.push_back('{cycle, c, mem_wr.line, mem_wr.full});
        check(buf_held.exists(c) && buf_held[c], "memory write without a buffer");
        ev = '{default: 0};
        ev.ctx  = c;
        ev.line = mem_wr.line;
        ev.kind = EV_SENT;
        ev.flag = 1'b1;
        ev.due  = cycle + wr_sent_lat;
        schedule(ev);
        ev.kind = EV_WR_EVT;
        ev.due  = cycle + wr_comp_lat;
        ev.err  = mem_wr_err.exists(mem_wr.line) ? mem_wr_err[mem_wr.line] : ERR_OK;
        // A far atomic that returns data is answered with the SN-F's CompData
        // to the requester alone
        if (mem_wr.atomic && mem_wr.opcode != REQ_ATOMIC_STORE) begin
          ev.kind     = EV_RD_EVT;
          ev.mem_kind = MEM_EVT_AMO_DATA;
          ev.flag     = 1'b0;
          check(amo_mem[int'(mem_wr.port)] == 0,
                $sformatf("second far atomic of port %0d taken by the memory requester",
                          int'(mem_wr.port)));
          amo_mem[int'(mem_wr.port)]++;
          amo_port[c] = int'(mem_wr.port);
        end
        schedule(ev);
      end
      if (buf_alloc_valid) begin
        check(buf_alloc.send == send_expected(int'(buf_alloc.ctx)),
              $sformatf("allocation of context %0d with send %0d", int'(buf_alloc.ctx),
                        buf_alloc.send));
        if (!buf_alloc_gnt) refused.push_back(int'(buf_alloc.ctx));
      end
      // A buffer bound with a direct snoop is seen before the snoop
      if (buf_alloc_valid && buf_alloc_gnt) begin
        int c;
        c = int'(buf_alloc.ctx);
        buf_log.push_back('{cycle, c, buf_alloc.use_reserve, int'(buf_alloc.count), buf_alloc.send,
                            int'(buf_alloc.port)});
        check(!(buf_held.exists(c) && buf_held[c]), "second buffer for one context");
        // While the first waiter waits, the reserve users hold at most
        // DBUF_RESERVE buffers
        if (buf_alloc.use_reserve) begin
          check(!u_dut.u_direct.wait_any_r || resv_held < DBUF_RESERVE,
                $sformatf("reserve allocation of context %0d with %0d reserve buffers held past a waiter",
                          c, resv_held));
          resv_held++;
        end
        buf_resv[c]  = buf_alloc.use_reserve;
        buf_held[c]  = 1'b1;
        buf_count[c] = int'(buf_alloc.count);
        held_bufs += buf_count[c];
        buf_send_port[c] = buf_alloc.send ? int'(buf_alloc.port) : -1;
        // A send allocation holds BEATS credits of its port until its free
        if (buf_alloc.send) begin
          int p;
          p = int'(buf_alloc.port);
          check(crd_total[p] - crd_held[p] >= BEATS,
                $sformatf("send allocation of port %0d with %0d of %0d credits held", p,
                          crd_held[p], crd_total[p]));
          check(send_last[p] != cycle - 1,
                $sformatf("send allocations of port %0d in two cycles running", p));
          send_last[p] = cycle;
          crd_held[p] += BEATS;
        end
      end
      if (snp_req_valid && snp_req_ready) begin
        snp_log.push_back('{cycle, int'(snp_req.ctx), snp_req.line, snp_req.opcode,
                            snp_req.targets});
        check((snp_req.targets & ~snp_pending) == '0, "snoop target not pending until taken");
        ev = '{default: 0};
        ev.kind = EV_SNP_DONE;
        ev.ctx  = int'(snp_req.ctx);
        ev.line = snp_req.line;
        ev.due  = cycle + SNP_LAT;
        // A holder returns data only where a U copy can exist, which the
        // tracker shows by owning a buffer
        ev.flag = snp_got.exists(snp_req.line) && snp_got[snp_req.line] &&
                  buf_held.exists(int'(snp_req.ctx)) && buf_held[int'(snp_req.ctx)];
        ev.resp.pass_dirty = snp_dirty.exists(snp_req.line) && snp_dirty[snp_req.line];
        ev.err = snp_err.exists(snp_req.line) ? snp_err[snp_req.line] : ERR_OK;
        schedule(ev);
      end
      if (buf_free_valid) begin
        int c;
        c = int'(buf_free_ctx);
        free_log.push_back(c);
        free_cyc.push_back(cycle);
        free_at[c] = cycle;
        check(buf_held.exists(c) && buf_held[c], "free of a buffer not held");
        if (buf_held.exists(c) && buf_held[c]) begin
          held_bufs -= buf_count[c];
          if (buf_send_port[c] >= 0) crd_held[buf_send_port[c]] -= BEATS;
          if (buf_resv[c]) resv_held--;
        end
        buf_held[c] = 1'b0;
      end
      if (buf_send_valid && buf_send_ready) begin
        int c;
        c = int'(buf_send.ctx);
        send_log.push_back('{cycle, c, buf_send.resp});
        check(buf_held.exists(c) && buf_held[c], "send from a buffer not held");
        ev = '{default: 0};
        ev.kind = EV_SENT;
        ev.ctx  = c;
        ev.due  = cycle + 3;
        schedule(ev);
        if (ctx_txn.exists(c)) begin
          txns[ctx_txn[c]].state      = buf_send.resp.state;
          txns[ctx_txn[c]].pass_dirty = buf_send.resp.pass_dirty;
          check(int'(buf_send.port) == txns[ctx_txn[c]].port, "send to the wrong port");
          check(int'(buf_send.txn_id) == ctx_txn[c], "send with the wrong txn_id");
          if (auto_ack && wants_ack(ctx_txn[c])) begin
            ev.kind = EV_ACK;
            ev.due  = cycle + 5;
            ev.port = txns[ctx_txn[c]].port;
            schedule(ev);
          end
        end
      end
      for (int p = 0; p < NUM_RN; p++) begin
        if (rsp_out_valid[p] && rsp_out_ready[p]) begin
          kh_rsp_flit_t f;
          int           t;
          f = rsp_out[p];
          rsp_log.push_back('{cycle, p, f});
          t = int'(f.txn_id);
          check(f.src_id == NODE_HN && int'(f.tgt_id) == p, "response ids");
          check(txns.exists(t) && txns[t].port == p, "response for an unknown request");
          if (txns.exists(t)) begin
            ctx_txn[int'(f.dbid)] = t;
            txns[t].ctx = int'(f.dbid);
            if (f.opcode inside {RSP_COMP, RSP_COMP_DBID_RESP}) begin
              txns[t].completions++;
              txns[t].state = f.resp.state;
            end
            if (f.opcode inside {RSP_DBID_RESP, RSP_COMP_DBID_RESP}) begin
              ev = '{default: 0};
              ev.kind   = EV_DAT;
              ev.ctx    = int'(f.dbid);
              ev.dat_op = (f.opcode == RSP_COMP_DBID_RESP) ? DAT_CB_WR_DATA : DAT_NCB_WR_DATA;
              ev.resp   = cb_resp.exists(txns[t].line) ? cb_resp[txns[t].line] : '0;
              ev.due    = cycle + 2;
              ev.beat   = 1;
              schedule(ev);
              ev.due  = cycle + 3;
              ev.beat = 0;
              schedule(ev);
            end
            if (f.opcode == RSP_COMP && auto_ack && wants_ack(t)) begin
              ev = '{default: 0};
              ev.kind = EV_ACK;
              ev.ctx  = int'(f.dbid);
              ev.port = p;
              ev.due  = cycle + 2;
              schedule(ev);
            end
          end
        end
      end
      if (amo_req_valid) begin
        ev = '{default: 0};
        ev.kind = EV_AMO_DONE;
        ev.ctx  = int'(amo_req.ctx);
        ev.due  = cycle + AMO_LAT;
        schedule(ev);
      end
      if (err_valid) err_log.push_back('{cycle, err});
      if (vb_free_valid) vb_log.push_back('{cycle, int'(vb_free)});
      if (sf_victim_valid) victim_cycles.push_back(cycle);
    end
    held_seen <= held_bufs;
    // The link's room flag: BEATS credits not held, counting every take up
    // to this cycle
    for (int p = 0; p < NUM_RN; p++) buf_crd_room[p] <= crd_total[p] - crd_held[p] >= BEATS;
    // The memory requester's busy flag of far atomics that return data,
    // registered, so it covers the tracker's write register a cycle late
    for (int p = 0; p < NUM_RN; p++) begin
      amo_busy[p] <= i_rst_n && ((amo_mem[p] != 0) ||
                                 (mem_wr_valid && mem_wr.atomic &&
                                  (mem_wr.opcode != REQ_ATOMIC_STORE) && (int'(mem_wr.port) == p)));
    end
  end

  // ---------------------------------------------------------------------------
  // Request driver
  // ---------------------------------------------------------------------------

  // Tasks stage a request and wait for the next rising edge. The driver puts
  // the staged requests on the lanes at the falling edge and clears them, so a
  // lane drops after one cycle unless a task stages another. Valid is never
  // set and cleared by two assignments at one edge, which Verilator orders by
  // their place in the source when they sit in a loop of a waiting task.
  kh_alloc_t [1:0] alloc_staged;
  logic      [1:0] alloc_staged_valid;

  always @(negedge i_clk) begin
    alloc              = alloc_staged;
    alloc_valid        = alloc_staged_valid;
    alloc_staged_valid = '0;
  end

  // ---------------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------------

  task automatic reset_all();
    i_rst_n            = 1'b0;
    alloc_valid        = '0;
    alloc              = '0;
    alloc_staged_valid = '0;
    ready_pct   = 100;
    auto_ack    = 1'b1;
    dat_stall   = 1'b0;
    done_stall  = 1'b0;
    sf_hold     = 1'b0;
    snp_stall   = 1'b0;
    send_stall  = 1'b0;
    rsp_stall   = '0;
    wr_comp_lat = WR_LAT;
    wr_sent_lat = 3;
    mem_lat     = MEM_LAT;
    connected   = '1;
    txns.delete();
    sf_presence.delete();
    sf_uniq.delete();
    sf_damaged.delete();
    sf_replay.delete();
    sf_take.delete();
    sf_swap_valid.delete();
    sf_swap.delete();
    snp_got.delete();
    snp_dirty.delete();
    snp_err.delete();
    mem_drop.delete();
    dat_hold.delete();
    done_hold.delete();
    mem_wr_err.delete();
    cb_resp.delete();
    lkup_log.delete();
    rd_log.delete();
    dec_log.delete();
    wr_log.delete();
    snp_log.delete();
    buf_log.delete();
    free_log.delete();
    free_cyc.delete();
    free_at.delete();
    send_log.delete();
    rsp_log.delete();
    err_log.delete();
    vb_log.delete();
    res_log.delete();
    ack_log.delete();
    victim_cycles.delete();
    hold_ack.delete();
    ctx_txn.delete();
    ctx_line.delete();
    buf_held.delete();
    buf_count.delete();
    buf_send_port.delete();
    refused.delete();
    spec_open.delete();
    buf_resv.delete();
    amo_port.delete();
    amo_data_cyc.delete();
    held_bufs = 0;
    resv_held = 0;
    for (int p = 0; p < NUM_RN; p++) begin
      crd_total[p] = CRD_DEFAULT;
      crd_held[p]  = 0;
      send_last[p] = -2;
      amo_mem[p]   = 0;
    end
    repeat (4) @(posedge i_clk);
    #0.1 i_rst_n = 1'b1;
    repeat (2) @(posedge i_clk);
  endtask

  function automatic kh_alloc_t make_req(input int txn, input kh_req_op_e op, input int port,
                                         input kh_line_t line, input bit ack);
    kh_alloc_t a;
    a = '0;
    a.req.opcode       = op;
    a.req.txn_id       = kh_txn_id_t'(txn);
    a.req.addr         = {line, 6'd0};
    a.req.size         = 3'd6;
    a.req.exp_comp_ack = ack;
    a.req.snoopable    = !(op inside {REQ_READ_NO_SNP, REQ_WRITE_NO_SNP_FULL,
                                      REQ_WRITE_NO_SNP_PTL});
    a.port             = RN_W'(port);
    a.high             = 1'b1;
    return a;
  endfunction

  task automatic note_txn(input int txn, input kh_req_op_e op, input int port, input kh_line_t line,
                          input bit ack);
    txn_t t;
    t = '{op: op, port: port, line: line, ack: ack, ctx: -1, completions: 0, alloc_cycle: 0,
          state: CS_I, pass_dirty: 0, far: 0};
    txns[txn] = t;
  endtask

  // Presents one request on a lane for one cycle
  task automatic issue(input int txn, input kh_req_op_e op, input int port, input kh_line_t line,
                       input bit ack = 1'b1, input int lane = 0);
    note_txn(txn, op, port, line, ack);
    alloc_staged[lane]       = make_req(txn, op, port, line, ack);
    alloc_staged_valid[lane] = 1'b1;
    @(posedge i_clk);
    txns[txn].alloc_cycle = cycle;
  endtask

  task automatic issue_pair(input int txn0, input kh_req_op_e op0, input int port0,
                            input kh_line_t line0, input int txn1, input kh_req_op_e op1,
                            input int port1, input kh_line_t line1);
    note_txn(txn0, op0, port0, line0, 1'b1);
    note_txn(txn1, op1, port1, line1, 1'b1);
    alloc_staged[0]    = make_req(txn0, op0, port0, line0, 1'b1);
    alloc_staged[1]    = make_req(txn1, op1, port1, line1, 1'b1);
    alloc_staged_valid = 2'b11;
    @(posedge i_clk);
  endtask

  task automatic wait_idle(input string name);
    int n;
    int quiet;
    n     = 0;
    quiet = 0;
    while (quiet < 4 && n < TIMEOUT) begin
      @(posedge i_clk);
      #0.1;
      n++;
      if (busy || free_cnt != (TRK_W + 1)'(NUM_TRK) || events.size() != 0) quiet = 0;
      else quiet++;
    end
    check(n < TIMEOUT, {name, ": tracker did not drain"});
    check(entry_cg_en == '0, {name, ": entry clock enable high while idle"});
    check(held_bufs == 0, {name, ": buffers still held"});
    foreach (txns[t]) begin
      check(txns[t].completions == 1,
            $sformatf("%s: txn %0d has %0d completions", name, t, txns[t].completions));
    end
  endtask

  function automatic int count_snoops(input kh_snp_op_e op);
    int n;
    n = 0;
    foreach (snp_log[i]) if (snp_log[i].op == op) n++;
    return n;
  endfunction

  function automatic int find_rsp(input int txn, input kh_rsp_op_e op);
    foreach (rsp_log[i]) begin
      if (int'(rsp_log[i].flit.txn_id) == txn && rsp_log[i].flit.opcode == op) return i;
    end
    return -1;
  endfunction

  `include "tests_pocq.svh"

  // ---------------------------------------------------------------------------
  // Test list
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    fails  = 0;
    checks = 0;
    run_all();
    $display("pocq unit testbench: %0d checks, %0d failed", checks, fails);
    if (fails == 0) $display("%0d passed, 0 failed", tests_run);
    else $display("%0d passed, %0d failed", tests_run - tests_failed, tests_failed);
    if (fails != 0) $error("pocq unit testbench failed");
    $finish;
  end

endmodule
