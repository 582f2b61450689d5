// =============================================================================
// kh_pocq_entry.sv  Flow engine of one tracker entry
// =============================================================================

module kh_pocq_entry
  import kh_pkg::*;
  import kh_pocq_pkg::*;
#(
    parameter int IDX = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_alloc,
    // Event buses are shared, so their context fields are decoded outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_alloc_t i_alloc_data,
    input  logic      i_active,
    input  kh_line_t  i_line,
    output logic      o_valid,
    output logic      o_high,
    output logic      o_ack_wait,
    output logic      o_replay_wait,
    output logic      o_release,
    output logic      o_closing,
    output logic      o_amo_far,
    output logic      o_amo_held,

    output logic        o_lkup_req,
    output kh_sf_lkup_t o_lkup,
    input  logic        i_lkup_gnt,
    input  logic        i_res_valid,
    input  kh_sf_res_t  i_res,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        i_wake,

    output logic        o_rd_req,
    output kh_mem_rd_t  o_rd,
    input  logic        i_rd_gnt,
    output logic        o_dec_req,
    output kh_mem_dec_t o_dec,
    input  logic        i_dec_gnt,
    output logic        o_wr_req,
    output kh_mem_wr_t  o_wr,
    input  logic        i_wr_gnt,
    input  logic        i_rd_evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_mem_evt_t i_rd_evt,
    input  logic        i_wr_evt_valid,
    input  kh_mem_evt_t i_wr_evt,

    output logic          o_snp_req,
    output kh_snp_req_t   o_snp,
    input  logic          i_snp_gnt,
    output logic          o_snp_pend,
    output logic          o_direct_ok,
    input  logic          i_fwd_take,
    output logic          o_fwd_cancel,
    input  logic          i_snp_done_valid,
    input  kh_snp_done_t  i_snp_done,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic          o_buf_req,
    output kh_buf_alloc_t o_buf,
    input  logic          i_buf_gnt,
    output logic          o_free_req,
    input  logic          i_free_gnt,
    output logic          o_send_req,
    output kh_buf_send_t  o_send,
    input  logic          i_send_gnt,
    input  logic          i_dat_evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_dat_evt_t   i_dat_evt,
    input  logic          i_sent_evt_valid,
    input  kh_sent_evt_t  i_sent_evt,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                    o_rsp_req,
    output logic         [RN_W-1:0] o_rsp_port,
    output kh_rsp_flit_t            o_rsp,
    input  logic                    i_rsp_gnt,
    input  logic                    i_comp_ack,

    output logic        o_err_req,
    output kh_err_evt_t o_err,
    input  logic        i_err_gnt,

    output logic        o_amo_req,
    output kh_amo_req_t o_amo,
    input  logic        i_amo_gnt,
    input  logic        i_amo_done,
    output logic        o_amo_visible,

    output logic         o_excl_req,
    output kh_excl_req_t o_excl,
    input  logic         i_excl_gnt,
    input  logic         i_excl_skip,
    input  logic         i_excl_done,
    input  logic         i_excl_pass,

    input  logic             i_ord_pred_valid,
    input  logic [TRK_W-1:0] i_ord_pred,
    output logic [TRK_W-1:0] o_ord_pred,
    input  logic             i_pred_wr_done,
    input  logic             i_pred_comp_done,
    input  logic             i_pred_release,
    output logic             o_ord_wr_done,
    output logic             o_ord_comp_done,

    output logic o_cg_en
);

  localparam kh_ctx_t CTX = kh_ctx_t'(IDX);

  kh_pocq_entry_t st_r;
  kh_pocq_entry_t st_nxt;

  // ---------------------------------------------------------------------------
  // Progress conditions
  // ---------------------------------------------------------------------------

  logic lkup_done;
  logic snoop_quiet;
  logic data_in;
  logic buffer_idle;
  logic work_done;
  logic atomic;
  logic amo_store;
  logic amo_busy;
  logic amo_read_busy;
  logic amo_data_evt;

  assign lkup_done = !st_r.lkup_todo && !st_r.lkup_wait && !st_r.replay_wait;
  assign snoop_quiet = lkup_done && !st_r.snp_todo && !st_r.snp_wait;
  assign data_in = st_r.beats_left == '0;
  assign atomic = st_r.flow == FLOW_ATOMIC;
  assign amo_store = st_r.opcode == REQ_ATOMIC_STORE;
  assign amo_busy = st_r.amo_todo || st_r.amo_wait || st_r.fwd_todo;
  assign amo_read_busy = atomic && (st_r.rd_todo || st_r.rd_spec_out || st_r.rd_done_wait);

  assign buffer_idle = snoop_quiet && data_in && !st_r.send_todo && !st_r.send_wait &&
                       !st_r.wr_todo && !st_r.wr_sent_wait && !st_r.dbid_todo && !amo_busy &&
                       !amo_read_busy;
  assign work_done   = snoop_quiet && data_in && !st_r.wr_todo && !st_r.wr_comp_wait &&
                       !st_r.dbid_todo;

  // Exclusive monitor
  logic         excl_busy;
  logic         store_wait;
  logic         clear_ready;
  kh_resp_err_e exok;

  assign excl_busy  = st_r.excl_todo || st_r.excl_wait;
  assign store_wait = excl_busy && (st_r.excl_op == EXCL_STORE);
  assign exok       = st_r.excl_ok ? ERR_EXOK : ERR_OK;

  // A clearing request clears the monitors of its line once its new value is
  // visible: an atomic at its visibility mark, a write at the SN-F Comp, any
  // other flow when its snoops are answered
  assign clear_ready = atomic ? st_r.excl_seen : work_done;

  // Ordered stream. A write waits for the write before it in its stream to
  // be answered by the SN-F, to send its Comp and to release.
  logic pred_wr_wait;
  logic pred_comp_wait;

  assign pred_wr_wait   = st_r.ord_pred_valid && !i_pred_wr_done;
  assign pred_comp_wait = st_r.ord_pred_valid && !i_pred_comp_done;

  // A read whose snoop brought no data frees its buffer before it confirms
  // the read, so its DMT beats never wait for the DAT credits that the
  // buffer holds
  logic dmt_wait;

  assign dmt_wait = st_r.buf_held && (st_r.dec_action == DEC_CONFIRM);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic dbid_ready;
  logic comp_ask;
  logic comp_ready;
  logic wr_ask;
  logic rsp_ask;
  logic fwd_ready;
  logic amo_comp_ready;

  // An AtomicStore learns from its lookup whether Comp rides on the DBIDResp
  assign dbid_ready = st_r.dbid_todo && st_r.buf_held && (!(atomic && amo_store) || lkup_done);

  // Atomic Comp waits for the snoops, and for a far store also for the SN-F
  assign amo_comp_ready = snoop_quiet && !st_r.dbid_todo &&
                          (!st_r.far_exec || (!st_r.fwd_todo && !st_r.wr_comp_wait));

  // An Evict needs nothing from its lookup to complete, so its Comp goes out
  // beside the lookup. The entry still holds the line until the SF is updated.
  assign comp_ask   = st_r.comp_todo && !store_wait &&
                      (atomic ? amo_comp_ready : (work_done || st_r.flow == FLOW_EVICT));
  assign comp_ready = comp_ask && !pred_comp_wait;

  // A far atomic goes to the SN-F after the snoop data write has its Comp
  assign fwd_ready = st_r.fwd_todo && st_r.buf_held && data_in && snoop_quiet && !st_r.wr_todo &&
                     !st_r.wr_sent_wait && !st_r.wr_comp_wait;

  assign o_lkup_req = st_r.valid && i_active && st_r.lkup_todo && !store_wait;
  assign o_rd_req = st_r.valid && i_active && st_r.rd_todo && !(atomic && !st_r.buf_held) &&
                    !st_r.rcpt_todo;
  assign o_dec_req = st_r.valid && st_r.dec_todo && st_r.rd_spec_out && !dmt_wait;
  assign o_snp_req = st_r.valid && i_active && st_r.snp_todo && !st_r.buf_todo;
  assign o_buf_req = st_r.valid && i_active && st_r.buf_todo;
  assign o_free_req = st_r.valid && st_r.buf_held && buffer_idle;
  assign o_send_req = st_r.valid && st_r.send_todo && (!atomic || (st_r.init_in && snoop_quiet));
  assign o_wr_req = st_r.valid && ((st_r.wr_todo && st_r.buf_held && data_in && snoop_quiet &&
                                    !store_wait && !pred_wr_wait) || fwd_ready);
  assign o_amo_req = st_r.valid && st_r.amo_todo && st_r.init_in && data_in && snoop_quiet;
  assign o_rsp_req = st_r.valid && ((i_active && (dbid_ready || comp_ready)) || st_r.rcpt_todo);
  assign o_err_req = st_r.valid && (st_r.ack_err_todo || st_r.sn_err_count != '0);
  assign o_excl_req = st_r.valid && i_active && st_r.excl_todo &&
                      (st_r.excl_op != EXCL_CLEAR || clear_ready);

  // Write and response asked, without the ordered stream's predecessor
  assign wr_ask  = st_r.valid && ((st_r.wr_todo && st_r.buf_held && data_in && snoop_quiet &&
                                   !store_wait) || fwd_ready);
  assign rsp_ask = st_r.valid && ((i_active && (dbid_ready || comp_ask)) || st_r.rcpt_todo);

  // Closing: every message to the requester has left and only its CompAck is
  // awaited, which the home node always accepts
  assign o_closing = st_r.valid && i_active && lkup_done && !st_r.rd_todo && !st_r.rd_spec_out &&
                     !st_r.dec_todo && !st_r.rd_done_wait && !st_r.snp_todo && !st_r.snp_wait &&
                     !st_r.buf_todo && !st_r.buf_held && !st_r.send_todo && !st_r.send_wait &&
                     !st_r.wr_todo && !st_r.wr_sent_wait && !st_r.wr_comp_wait && data_in &&
                     !st_r.dbid_todo && !st_r.comp_todo && !st_r.ack_err_todo &&
                     st_r.sn_err_count == '0 && !amo_busy &&
                     !excl_busy && !st_r.ord_pred_valid && !st_r.rcpt_todo;
  // The CompAck frees the entry in the cycle it arrives
  assign o_release = o_closing && (!st_r.ack_wait || i_comp_ack);

  // The line's new value is visible from the SN-F's answer to the NewData
  // write, or to the far atomic itself
  assign amo_data_evt = i_rd_evt_valid && i_rd_evt.kind == MEM_EVT_AMO_DATA;
  assign o_amo_visible = st_r.valid && atomic &&
                         (amo_data_evt || (i_wr_evt_valid && i_wr_evt.kind == MEM_EVT_WR_COMP)) &&
                         (st_r.far_exec ? !st_r.fwd_todo : !st_r.amo_todo && !st_r.amo_wait);

  // A far atomic that returns data, and the same past its buffer grant
  assign o_amo_far  = st_r.valid && atomic && st_r.far_exec && kh_amo_returns_data(st_r.opcode);
  assign o_amo_held = o_amo_far && !st_r.buf_todo;

  assign o_valid = st_r.valid;
  assign o_ord_pred = st_r.ord_pred;
  assign o_ord_wr_done = st_r.valid && !st_r.wr_todo && !st_r.wr_sent_wait && !st_r.wr_comp_wait;
  assign o_ord_comp_done = st_r.valid && !st_r.comp_todo;
  assign o_high = st_r.high;
  assign o_ack_wait = st_r.valid && st_r.ack_wait;
  assign o_replay_wait = st_r.valid && st_r.replay_wait;

  // ---------------------------------------------------------------------------
  // Payloads
  // ---------------------------------------------------------------------------

  kh_pocq_plan_t plan;
  logic          wr_full;

  // The lookup carries the plan to its result. An exclusive read is never
  // forwarded, because EXOK is added only to data that the home node sends.
  always_comb begin
    plan = kh_pocq_plan(st_r.flow, st_r.opcode, st_r.port);
    if (st_r.excl_ok && (st_r.excl_op == EXCL_SET)) plan.fwd_u = 1'b0;
  end

  always_comb begin
    unique case (st_r.flow)
      FLOW_WRITE_NO_SNP: wr_full = st_r.opcode == REQ_WRITE_NO_SNP_FULL;
      FLOW_WRITE_UNIQUE: wr_full = st_r.opcode == REQ_WRITE_UNIQUE_FULL || st_r.snp_dirty;
      default:           wr_full = 1'b1;
    endcase
  end

  always_comb begin
    o_lkup            = '0;
    o_lkup.ctx        = CTX;
    o_lkup.line       = i_line;
    o_lkup.op         = kh_sf_op(st_r.opcode);
    o_lkup.req_is_rnf = int'(st_r.port) < NUM_RNF;
    o_lkup.rnf        = st_r.port[RNF_W-1:0];
    o_lkup.carry      = '{plan: plan, fwd_port: st_r.port, fwd_txn_id: st_r.txn_id};

    o_rd              = '0;
    o_rd.ctx          = CTX;
    o_rd.line         = i_line;
    o_rd.mode         = st_r.rd_mode;
    o_rd.port         = st_r.port;
    o_rd.txn_id       = st_r.txn_id;
    // The state is only meaningful on a decided read, and a speculative read
    // must hold its payload while the lookup result changes the state
    o_rd.resp.state   = (st_r.rd_mode == RD_SPEC) ? CS_I : st_r.rd_state;
    o_rd.resp_err     = (st_r.rd_mode == RD_SPEC) ? ERR_OK : kh_worst_err(st_r.snp_err, exok);

    o_dec             = '0;
    o_dec.ctx         = CTX;
    o_dec.action      = st_r.dec_action;
    o_dec.resp.state  = st_r.rd_state;
    o_dec.resp_err    = kh_worst_err(st_r.snp_err, exok);

    o_wr              = '0;
    o_wr.ctx          = CTX;
    o_wr.line         = i_line;
    o_wr.full         = wr_full;
    // NewData of a near atomic, or the request and TxnData of a far one
    if (atomic) begin
      o_wr.sel = st_r.far_exec ? BUF_SEL_INITIAL : BUF_SEL_NEW;
      if (fwd_ready && !st_r.wr_todo) begin
        o_wr.full   = 1'b0;
        o_wr.sel    = BUF_SEL_TXN;
        o_wr.atomic = 1'b1;
        o_wr.opcode = st_r.opcode;
        o_wr.amo_op = st_r.amo_op;
        o_wr.size   = st_r.size;
        o_wr.offset = st_r.offset;
        o_wr.endian = st_r.endian;
        o_wr.port   = st_r.port;
        o_wr.txn_id = st_r.txn_id;
      end
    end

    o_snp             = '0;
    o_snp.ctx         = CTX;
    o_snp.line        = i_line;
    o_snp.opcode      = st_r.snp_opcode;
    o_snp.targets     = st_r.snp_targets;
    o_snp.fwd_port    = st_r.port;
    o_snp.fwd_txn_id  = st_r.txn_id;

    o_buf             = '0;
    o_buf.ctx         = CTX;
    o_buf.count       = atomic ? 2'd3 : 2'd1;
    o_buf.use_reserve = st_r.buf_reserve;
    o_buf.send        = st_r.buf_send;
    o_buf.port        = st_r.port;

    o_send            = '0;
    o_send.ctx        = CTX;
    o_send.port       = st_r.port;
    o_send.txn_id     = st_r.txn_id;
    o_send.resp       = st_r.send_resp;
    o_send.resp_err   = kh_worst_err(kh_worst_err(st_r.snp_err, st_r.rd_err),
                                     kh_worst_err(st_r.wr_err, exok));

    o_rsp_port        = st_r.port;
    o_rsp             = '0;
    o_rsp.src_id      = NODE_HN;
    o_rsp.tgt_id      = kh_node_id_t'(st_r.port);
    o_rsp.txn_id      = st_r.txn_id;
    o_rsp.dbid        = kh_txn_id_t'(IDX);
    if (st_r.rcpt_todo) begin
      o_rsp.opcode = RSP_READ_RECEIPT;
    end else if (st_r.dbid_todo) begin
      o_rsp.opcode = (st_r.flow == FLOW_COPY_BACK || st_r.comp_merged) ? RSP_COMP_DBID_RESP
                                                                        : RSP_DBID_RESP;
    end else begin
      o_rsp.opcode     = RSP_COMP;
      o_rsp.resp.state = st_r.comp_state;
      o_rsp.resp_err   = kh_worst_err(kh_worst_err(st_r.wr_err, st_r.snp_err), exok);
    end

    o_amo        = '0;
    o_amo.ctx    = CTX;
    o_amo.opcode = st_r.opcode;
    o_amo.amo_op = st_r.amo_op;
    o_amo.size   = st_r.size;
    o_amo.offset = st_r.offset;
    o_amo.endian = st_r.endian;

    o_excl         = '0;
    o_excl.ctx     = CTX;
    o_excl.op      = st_r.excl_op;
    o_excl.monitor = {st_r.port[RNF_W-1:0], st_r.lp_id};
    o_excl.line    = i_line;

    // The CompAck error goes first. SN-F errors that meet a waiting report
    // are merged into it.
    o_err       = '0;
    o_err.count = ERR_CNT_W'(1);
    o_err.kind  = EVT_ERR_NO_COMP_ACK;
    o_err.addr  = {i_line, st_r.offset};
    o_err.port  = {1'b0, st_r.port};
    if (!st_r.ack_err_todo) begin
      o_err.count = ERR_CNT_W'(st_r.sn_err_count);
      o_err.kind  = EVT_ERR_SN_RESP;
      o_err.addr  = {i_line, LINE_OFS_W'(0)};
      o_err.port  = (RN_W + 1)'(kh_sn_node(kh_sn_port(i_line)));
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup result
  // ---------------------------------------------------------------------------

  kh_pocq_snoop_t res_snp;
  logic           res_confirm;
  kh_cstate_e     res_state;

  assign res_snp = kh_pocq_snoop(plan, i_res);

  // A read without a snoop confirms its speculative read
  always_comb begin
    res_confirm = 1'b0;
    res_state   = CS_I;
    unique case (st_r.flow)
      FLOW_READ_ONCE: res_confirm = !res_snp.snoop;
      FLOW_READ_SHARED: begin
        res_confirm = !res_snp.snoop;
        if (res_snp.snoop) res_state = i_res.damaged ? CS_UC : CS_SC;
        else res_state = (i_res.hit && !i_res.uniq) ? CS_SC : CS_UC;
      end
      FLOW_READ_UNIQUE: begin
        res_confirm = !res_snp.snoop;
        res_state   = CS_UC;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Direct snoop
  // ---------------------------------------------------------------------------

  // The tracker may decide the first snoop and the buffer with the lookup
  // result and grant both in the next cycle. A write that still waits for its
  // own buffer takes the engine path instead.
  assign o_direct_ok = st_r.valid && st_r.lkup_wait && !st_r.buf_todo;
  assign o_snp_pend  = st_r.valid && st_r.snp_todo;

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  logic snp_got;
  logic snp_dirty;
  logic snp_fwd;
  logic fwded;
  logic last_beat;

  // A declined forward hands its reserved forward FIFO room back
  assign snp_fwd      = kh_is_fwd_snoop(st_r.snp_opcode);
  assign fwded        = snp_fwd && i_snp_done.fwded;
  assign o_fwd_cancel = i_snp_done_valid && snp_fwd && !i_snp_done.fwded;

  assign snp_got   = i_snp_done.got_data && st_r.buf_held;
  assign snp_dirty = snp_got && i_snp_done.pass_dirty;
  assign last_beat = (st_r.beats_left & ~(BEATS'(1) << i_dat_evt.data_id)) == '0;

  always_comb begin
    st_nxt = st_r;

    // Grants
    if (i_lkup_gnt) begin
      st_nxt.lkup_todo = 1'b0;
      st_nxt.lkup_wait = 1'b1;
    end
    if (i_rd_gnt) begin
      st_nxt.rd_todo = 1'b0;
      if (st_r.rd_mode == RD_SPEC) st_nxt.rd_spec_out = 1'b1;
      else st_nxt.rd_done_wait = 1'b1;
    end
    if (i_dec_gnt) begin
      st_nxt.dec_todo    = 1'b0;
      st_nxt.rd_spec_out = 1'b0;
      if (st_r.dec_action inside {DEC_CONFIRM, DEC_TO_BUF}) st_nxt.rd_done_wait = 1'b1;
    end
    if (i_free_gnt) st_nxt.buf_held = 1'b0;
    if (i_send_gnt) begin
      st_nxt.send_todo = 1'b0;
      st_nxt.send_wait = 1'b1;
    end
    if (i_wr_gnt) begin
      st_nxt.wr_todo      = 1'b0;
      st_nxt.wr_sent_wait = 1'b1;
      st_nxt.wr_comp_wait = 1'b1;
      if (!st_r.wr_todo) st_nxt.fwd_todo = 1'b0;
    end
    if (i_rsp_gnt) begin
      if (st_r.rcpt_todo) begin
        st_nxt.rcpt_todo = 1'b0;
      end else if (st_r.dbid_todo) begin
        st_nxt.dbid_todo = 1'b0;
        if (st_r.comp_merged) st_nxt.comp_todo = 1'b0;
      end else begin
        st_nxt.comp_todo = 1'b0;
      end
    end
    if (i_amo_gnt) begin
      st_nxt.amo_todo = 1'b0;
      st_nxt.amo_wait = 1'b1;
    end
    if (i_amo_done) begin
      st_nxt.amo_wait = 1'b0;
      st_nxt.wr_todo  = 1'b1;
    end
    if (i_err_gnt) begin
      if (st_r.ack_err_todo) st_nxt.ack_err_todo = 1'b0;
      else st_nxt.sn_err_count = '0;
    end
    if (i_comp_ack) st_nxt.ack_wait = 1'b0;

    // Exclusive monitor. A failing store keeps its DBIDResp and data but
    // makes no lookup and no memory write.
    if (i_excl_skip) st_nxt.excl_todo = 1'b0;
    if (i_excl_gnt) begin
      st_nxt.excl_todo = 1'b0;
      st_nxt.excl_wait = 1'b1;
    end
    if (i_excl_done) begin
      st_nxt.excl_wait = 1'b0;
      if (st_r.excl_op == EXCL_STORE) begin
        st_nxt.excl_ok = i_excl_pass;
        if (!i_excl_pass && st_r.flow == FLOW_CLEAN_UNIQUE) begin
          st_nxt.lkup_todo  = 1'b0;
          st_nxt.comp_state = CS_SC;
        end
        if (!i_excl_pass && st_r.flow == FLOW_WRITE_NO_SNP) st_nxt.wr_todo = 1'b0;
      end
    end
    if (o_amo_visible) st_nxt.excl_seen = 1'b1;
    if (i_pred_release) st_nxt.ord_pred_valid = 1'b0;

    // Lookup replay
    if (st_r.replay_wait && i_wake) begin
      st_nxt.replay_wait = 1'b0;
      st_nxt.lkup_todo   = 1'b1;
    end

    // Memory events
    if (i_rd_evt_valid && i_rd_evt.kind == MEM_EVT_RD_DONE) begin
      st_nxt.rd_done_wait = 1'b0;
      if (atomic) begin
        st_nxt.init_in = 1'b1;
        st_nxt.rd_err  = i_rd_evt.resp_err;
      end
    end
    if (i_rd_evt_valid && i_rd_evt.kind == MEM_EVT_RD_DROPPED && st_r.rd_done_wait) begin
      st_nxt.rd_todo = 1'b1;
      st_nxt.rd_mode = atomic ? RD_BUF : RD_DMT;
    end
    // A far atomic's CompData has gone to the requester with the SN-F's
    // RespErr, reported on the read event bus
    if (amo_data_evt || (i_wr_evt_valid && i_wr_evt.kind == MEM_EVT_WR_COMP)) begin
      st_nxt.wr_comp_wait = 1'b0;
    end
    if (i_wr_evt_valid && i_wr_evt.kind == MEM_EVT_WR_COMP) begin
      st_nxt.wr_err = kh_worst_err(st_r.wr_err, i_wr_evt.resp_err);
      // The requester already has its completion, so the error is only logged
      if (i_wr_evt.resp_err != ERR_OK && st_r.flow != FLOW_WRITE_NO_SNP &&
          st_r.flow != FLOW_WRITE_UNIQUE && !st_r.comp_todo && !(atomic && st_r.send_todo)) begin
        st_nxt.sn_err_count = st_nxt.sn_err_count + 1'b1;
      end
    end

    // Buffer events
    if (i_sent_evt_valid) begin
      if (i_sent_evt.dest == SENT_TO_RN) st_nxt.send_wait = 1'b0;
      else st_nxt.wr_sent_wait = 1'b0;
    end
    if (i_dat_evt_valid && i_dat_evt.opcode inside {DAT_CB_WR_DATA, DAT_NCB_WR_DATA}) begin
      st_nxt.beats_left[i_dat_evt.data_id] = 1'b0;
      // CopyBack data is written only when it carries dirty ownership
      if (st_r.flow == FLOW_COPY_BACK && last_beat && st_r.beats_left != '0 &&
          i_dat_evt.resp.pass_dirty && i_dat_evt.resp.state != CS_I) begin
        st_nxt.wr_todo = 1'b1;
      end
    end

    // Lookup result
    if (i_res_valid) begin
      st_nxt.lkup_wait = 1'b0;
      if (i_res.replay) begin
        st_nxt.replay_wait = 1'b1;
      end else begin
        st_nxt.snp_targets = res_snp.targets;
        st_nxt.snp_todo    = res_snp.snoop;
        st_nxt.snp_opcode  = res_snp.opcode;
        if (res_snp.buffer) st_nxt.buf_todo = 1'b1;
        if (res_confirm) begin
          st_nxt.dec_todo   = 1'b1;
          st_nxt.dec_action = DEC_CONFIRM;
        end
        if (st_r.flow inside {FLOW_READ_ONCE, FLOW_READ_SHARED, FLOW_READ_UNIQUE}) begin
          st_nxt.rd_state = res_state;
        end
        if (atomic && !res_snp.snoop) begin
          st_nxt.comp_merged = amo_store;
          if (!st_r.far_exec) begin
            st_nxt.dec_todo   = st_r.rd_todo || st_r.rd_spec_out;
            st_nxt.dec_action = DEC_TO_BUF;
            if (!st_r.rd_todo && !st_r.rd_spec_out) begin
              st_nxt.rd_todo = 1'b1;
              st_nxt.rd_mode = RD_BUF;
            end
          end
        end
      end
    end

    // The direct path chose a forward for the result of the cycle before
    if (i_fwd_take) st_nxt.snp_opcode = plan.op_fwd;

    // Snoop and buffer grants
    if (i_snp_gnt) begin
      st_nxt.snp_todo = 1'b0;
      st_nxt.snp_wait = 1'b1;
    end
    if (i_buf_gnt) begin
      st_nxt.buf_todo = 1'b0;
      st_nxt.buf_held = 1'b1;
      // A near atomic reads ahead only when its buffers come before its lookup
      if (atomic && !st_r.far_exec && !i_res_valid && !st_r.rd_todo &&
          (st_r.lkup_todo || st_r.lkup_wait || st_r.replay_wait)) begin
        st_nxt.rd_todo = 1'b1;
        st_nxt.rd_mode = RD_SPEC;
      end
    end

    // Snoop outcome
    if (i_snp_done_valid) begin
      st_nxt.snp_wait  = 1'b0;
      st_nxt.snp_dirty = snp_dirty;
      st_nxt.snp_err   = i_snp_done.resp_err;
      unique case (st_r.flow)
        FLOW_READ_ONCE, FLOW_READ_SHARED, FLOW_READ_UNIQUE: begin
          st_nxt.dec_todo   = 1'b1;
          st_nxt.dec_action = (snp_got || fwded) ? DEC_CANCEL : DEC_CONFIRM;
          // The owner sent the line to the requester, and data passed back
          // with the forward is dirty and goes to memory
          if (fwded) begin
            st_nxt.wr_todo = snp_dirty;
          end else if (snp_got) begin
            st_nxt.send_todo       = 1'b1;
            st_nxt.send_resp       = '0;
            st_nxt.send_resp.state = st_r.rd_state;
            if (st_r.flow == FLOW_READ_ONCE) st_nxt.send_resp.state = CS_I;
            // Dirty data goes to the ReadUnique requester as UD instead of memory
            if (st_r.flow == FLOW_READ_UNIQUE && snp_dirty) begin
              st_nxt.send_resp.state      = CS_UD;
              st_nxt.send_resp.pass_dirty = 1'b1;
            end else begin
              st_nxt.wr_todo = snp_dirty;
            end
          end
        end
        FLOW_CLEAN_UNIQUE, FLOW_MAKE_UNIQUE, FLOW_MAINTENANCE: st_nxt.wr_todo = snp_dirty;
        // Snoop data is the InitialData of a near atomic. A far atomic writes
        // dirty data to the SN-F first and drops clean data.
        FLOW_ATOMIC: begin
          if (st_r.far_exec) begin
            st_nxt.wr_todo = snp_dirty;
            // The SN-F's CompData cannot carry it, so it is logged
            if (i_snp_done.resp_err != ERR_OK && !amo_store) begin
              st_nxt.sn_err_count = st_nxt.sn_err_count + 1'b1;
            end
          end else if (snp_got) begin
            st_nxt.init_in    = 1'b1;
            st_nxt.dec_todo   = st_r.rd_todo || st_r.rd_spec_out;
            st_nxt.dec_action = DEC_CANCEL;
          end else begin
            st_nxt.dec_todo   = st_r.rd_todo || st_r.rd_spec_out;
            st_nxt.dec_action = DEC_TO_BUF;
            if (!st_r.rd_todo && !st_r.rd_spec_out) begin
              st_nxt.rd_todo = 1'b1;
              st_nxt.rd_mode = RD_BUF;
            end
          end
        end
        default: ;
      endcase
    end

    // Release and allocation
    if (o_release) st_nxt = '0;

    if (i_alloc) begin
      st_nxt = '0;
      st_nxt.valid = 1'b1;
      st_nxt.flow = kh_pocq_flow(i_alloc_data.req.opcode);
      st_nxt.opcode = i_alloc_data.req.opcode;
      st_nxt.port = i_alloc_data.port;
      st_nxt.txn_id = i_alloc_data.req.txn_id;
      st_nxt.offset = i_alloc_data.req.addr[LINE_OFS_W-1:0];
      st_nxt.high = i_alloc_data.high;
      st_nxt.lkup_todo = !(st_nxt.flow inside {FLOW_READ_NO_SNP, FLOW_WRITE_NO_SNP});
      st_nxt.rd_todo     = st_nxt.flow inside {FLOW_READ_NO_SNP, FLOW_READ_ONCE,
                                               FLOW_READ_SHARED, FLOW_READ_UNIQUE};
      st_nxt.rd_mode = (st_nxt.flow == FLOW_READ_NO_SNP) ? RD_DMT : RD_SPEC;
      st_nxt.buf_todo    = st_nxt.flow inside {FLOW_COPY_BACK, FLOW_WRITE_NO_SNP, FLOW_WRITE_UNIQUE,
                                               FLOW_ATOMIC};
      st_nxt.buf_reserve = st_nxt.flow == FLOW_COPY_BACK;
      // Reads through a buffer and near atomics that return data send from
      // their buffers, and take DAT credits with them
      st_nxt.buf_send    = (st_nxt.flow inside {FLOW_READ_ONCE, FLOW_READ_SHARED,
                                                FLOW_READ_UNIQUE}) ||
                           (!i_alloc_data.far_exec && kh_amo_returns_data(st_nxt.opcode));
      st_nxt.dbid_todo = st_nxt.buf_todo;
      st_nxt.beats_left = st_nxt.buf_todo ? '1 : '0;
      st_nxt.wr_todo = st_nxt.flow inside {FLOW_WRITE_NO_SNP, FLOW_WRITE_UNIQUE};
      st_nxt.comp_todo   = st_nxt.flow inside {FLOW_CLEAN_UNIQUE, FLOW_MAKE_UNIQUE, FLOW_EVICT,
                                               FLOW_WRITE_NO_SNP, FLOW_WRITE_UNIQUE,
                                               FLOW_MAINTENANCE};
      st_nxt.comp_state = (st_nxt.flow inside {FLOW_CLEAN_UNIQUE, FLOW_MAKE_UNIQUE}) ? CS_UC : CS_I;
      st_nxt.ack_wait = i_alloc_data.req.exp_comp_ack &&
          (kh_needs_comp_ack(st_nxt.opcode) || kh_pocq_is_read(st_nxt.opcode));
      st_nxt.ack_err_todo = kh_needs_comp_ack(st_nxt.opcode) && !i_alloc_data.req.exp_comp_ack;
      st_nxt.lp_id = i_alloc_data.req.lp_id;
      st_nxt.ord_pred_valid = i_ord_pred_valid;
      st_nxt.ord_pred = i_ord_pred;
      st_nxt.rcpt_todo = int'(i_alloc_data.port) >= NUM_RNF && i_alloc_data.req.order &&
          kh_pocq_ordered_read(st_nxt.opcode);
      if (i_alloc_data.req.excl && int'(i_alloc_data.port) < NUM_RNF &&
          kh_pocq_excl_read(st_nxt.opcode)) begin
        st_nxt.excl_op   = EXCL_SET;
        st_nxt.excl_todo = 1'b1;
        st_nxt.excl_ok   = 1'b1;
      end else if (i_alloc_data.req.excl && int'(i_alloc_data.port) < NUM_RNF &&
                   kh_pocq_excl_store(st_nxt.opcode)) begin
        st_nxt.excl_op   = EXCL_STORE;
        st_nxt.excl_todo = 1'b1;
      end else if (kh_pocq_excl_clears(st_nxt.opcode)) begin
        st_nxt.excl_op   = EXCL_CLEAR;
        st_nxt.excl_todo = 1'b1;
      end
      if (st_nxt.flow == FLOW_ATOMIC) begin
        st_nxt.amo_op    = i_alloc_data.req.amo_op;
        st_nxt.size      = i_alloc_data.req.size;
        st_nxt.endian    = i_alloc_data.req.endian;
        st_nxt.far_exec  = i_alloc_data.far_exec;
        st_nxt.amo_todo  = !i_alloc_data.far_exec;
        st_nxt.fwd_todo  = i_alloc_data.far_exec;
        st_nxt.comp_todo = i_alloc_data.req.opcode == REQ_ATOMIC_STORE;
        st_nxt.send_todo = !i_alloc_data.far_exec && kh_amo_returns_data(st_nxt.opcode);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  logic gclk;

  // Clock enable and gate
  logic alloc_en;
  logic request_en;
  logic wait_en;
  logic event_en;

  // The enable reads the entry's own registers, its requests and events that
  // leave a register. Grants are left out to keep the arbiters off the path
  // into the gate, so every grant must find its own request set.
  assign alloc_en   = i_alloc || o_release || i_comp_ack;
  assign request_en = o_lkup_req || o_rd_req || o_dec_req || wr_ask || o_snp_pend || o_buf_req ||
                      o_free_req || o_send_req || rsp_ask || o_err_req || o_amo_req || o_excl_req;
  assign wait_en    = (st_r.replay_wait && i_wake) || st_r.amo_wait || st_r.excl_wait ||
                      (st_r.ord_pred_valid && i_pred_release);
  assign event_en   = i_res_valid || i_rd_evt_valid || i_wr_evt_valid || i_snp_done_valid ||
                      i_dat_evt_valid || i_sent_evt_valid;
  assign o_cg_en    = alloc_en || request_en || wait_en || event_en;

  kh_clkgate u_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (o_cg_en),
      .i_test_en(1'b0),
      .o_gclk   (gclk)
  );

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      st_r <= '0;
    end else begin
      st_r <= st_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cg_hold_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (st_nxt != st_r) |-> o_cg_en)
  else $error("tracker entry state changes with its clock enable low");
  a_alloc_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !st_r.valid);
  a_no_double_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_gnt |-> !st_r.buf_held);
  a_free_only_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_gnt |-> st_r.buf_held);
  a_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> st_r.lkup_wait);
  a_fwd_take_on_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fwd_take |-> $past(i_res_valid && !i_res.replay && res_snp.fwd && o_direct_ok));
  a_carry_matches_plan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> (i_res.carry.plan == plan) && (i_res.carry.fwd_port == st_r.port) &&
    (i_res.carry.fwd_txn_id == st_r.txn_id) && (i_res.line == i_line));
  a_fwd_read_flows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    snp_fwd |-> st_r.flow inside {FLOW_READ_ONCE, FLOW_READ_SHARED, FLOW_READ_UNIQUE});
  a_snoop_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_done_valid |-> st_r.snp_wait);
  a_closing_until_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_closing && !o_release) |=> o_closing);
  a_release_when_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_release |-> !i_alloc);
  a_sent_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sent_evt_valid |-> ((i_sent_evt.dest == SENT_TO_RN) ? st_r.send_wait : st_r.wr_sent_wait));
  a_pred_not_self :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    st_r.valid && st_r.ord_pred_valid |-> st_r.ord_pred != TRK_W'(IDX));
  a_excl_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_excl_done |-> st_r.excl_wait);
  a_excl_granted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_excl_gnt || i_excl_skip) |-> o_excl_req && !(i_excl_gnt && i_excl_skip));
  a_excl_store_before_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkup_gnt |-> !store_wait);
  a_amo_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_amo_done |-> st_r.amo_wait);
  a_amo_granted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_amo_gnt |-> o_amo_req);
  a_amo_near_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_amo_req |-> atomic && !st_r.far_exec);
  a_sn_err_count_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (st_nxt.sn_err_count < st_r.sn_err_count) |-> i_err_gnt && !st_r.ack_err_todo)
  else $error("tracker entry dropped a waiting SN-F error");
  a_write_comp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_evt_valid |-> st_r.wr_comp_wait);
  a_read_event_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_evt_valid |-> st_r.rd_done_wait || (amo_data_evt && st_r.far_exec && st_r.wr_comp_wait));
  a_snoop_granted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_gnt |-> o_snp_pend);
  a_buffer_granted_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_gnt |-> o_buf_req);

  // Data sent by DMT needs credits that no buffer holds
  a_dmt_without_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((o_dec_req && (st_r.dec_action == DEC_CONFIRM)) || (o_rd_req && (st_r.rd_mode == RD_DMT))) |->
      !st_r.buf_held);
  a_send_flow_sends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_send_req |-> st_r.buf_send);

  // Grants and awaited answers find the gate open
  a_cg_gnt_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_lkup_gnt || i_rd_gnt || i_dec_gnt || i_wr_gnt || i_snp_gnt || i_buf_gnt || i_free_gnt ||
     i_send_gnt || i_rsp_gnt || i_err_gnt || i_amo_gnt || i_amo_done || i_excl_gnt ||
     i_excl_skip || i_excl_done || i_fwd_take || i_comp_ack || i_res_valid || i_rd_evt_valid ||
     i_wr_evt_valid || i_snp_done_valid || i_dat_evt_valid || i_sent_evt_valid) |-> o_cg_en)
  else $error("tracker entry grant or event with its clock gate closed");

  // Each grant comes with its own request term
  a_lkup_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lkup_gnt |-> o_lkup_req);
  a_rd_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_gnt |-> o_rd_req);
  a_dec_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dec_gnt |-> o_dec_req);
  a_wr_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_gnt |-> wr_ask);
  a_free_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_gnt |-> o_free_req);
  a_send_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_send_gnt |-> o_send_req);
  a_rsp_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_gnt |-> rsp_ask);
  a_err_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_gnt |-> o_err_req);
  a_fwd_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fwd_take |-> o_snp_pend);
`endif

endmodule
