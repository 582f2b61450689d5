// =============================================================================
// kh_pocq_victim.sv  Back-invalidation engine of one victim context
// =============================================================================

module kh_pocq_victim
  import kh_pkg::*;
  import kh_pocq_pkg::*;
#(
    parameter int VB = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic          i_load,
    // The line and index are taken by the CAM
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_sf_victim_t i_victim,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          i_remove,
    input  logic          i_active,
    input  kh_line_t      i_line,
    output logic          o_release_req,
    input  logic          i_release_gnt,

    output logic         o_snp_req,
    output kh_snp_req_t  o_snp,
    output logic         o_snp_pend,
    input  logic         i_snp_gnt,
    input  logic         i_snp_done_valid,
    // Event buses are shared, so the context field is decoded outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  kh_snp_done_t i_snp_done,

    output logic          o_buf_req,
    output kh_buf_alloc_t o_buf,
    input  logic          i_buf_gnt,
    output logic          o_free_req,
    input  logic          i_free_gnt,

    output logic         o_wr_req,
    output kh_mem_wr_t   o_wr,
    input  logic         i_wr_gnt,
    input  logic         i_wr_evt_valid,
    input  kh_mem_evt_t  i_wr_evt,
    input  logic         i_sent_evt_valid,
    input  kh_sent_evt_t i_sent_evt,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic        o_err_req,
    output kh_err_evt_t o_err,
    input  logic        i_err_gnt,

    output logic o_cg_en
);

  localparam kh_ctx_t CTX = kh_ctx_t'(NUM_TRK + VB);

  kh_pocq_victim_t st_r;
  kh_pocq_victim_t st_nxt;
  logic            gclk;

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  logic            snoop_quiet;

  assign snoop_quiet = !st_r.snp_todo && !st_r.snp_wait;

  assign o_buf_req = st_r.valid && i_active && st_r.buf_todo;
  assign o_snp_req = st_r.valid && i_active && st_r.snp_todo && !st_r.buf_todo;
  assign o_snp_pend = st_r.valid && st_r.snp_todo;
  assign o_wr_req = st_r.valid && st_r.wr_todo && snoop_quiet;
  assign o_free_req = st_r.valid && st_r.buf_held && snoop_quiet && !st_r.wr_todo &&
                      !st_r.wr_sent_wait;
  assign o_err_req = st_r.valid && (st_r.err_todo || st_r.snp_err_todo);

  assign o_release_req = st_r.valid && i_active && snoop_quiet && !st_r.buf_todo &&
                         !st_r.buf_held && !st_r.wr_todo && !st_r.wr_sent_wait &&
                         !st_r.wr_comp_wait && !st_r.err_todo && !st_r.snp_err_todo;

  always_comb begin
    o_snp             = '0;
    o_snp.ctx         = CTX;
    o_snp.line        = i_line;
    o_snp.opcode      = SNP_CLEAN_INVALID;
    o_snp.targets     = st_r.presence;

    o_buf             = '0;
    o_buf.ctx         = CTX;
    o_buf.count       = 2'd1;
    o_buf.use_reserve = 1'b1;
    o_buf.send        = 1'b0;

    o_wr              = '0;
    o_wr.ctx          = CTX;
    o_wr.line         = i_line;
    o_wr.full         = 1'b1;

    o_err             = '0;
    o_err.count       = ERR_CNT_W'(1);
    o_err.kind        = EVT_ERR_SN_RESP;
    o_err.port        = (RN_W + 1)'(kh_sn_node(kh_sn_port(i_line)));
    o_err.addr        = {i_line, LINE_OFS_W'(0)};

    // A snoop error has no requester to reach, so the home node is the port
    if (st_r.snp_err_todo) o_err.port = (RN_W + 1)'(NODE_HN);
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  always_comb begin
    st_nxt = st_r;

    if (i_buf_gnt) begin
      st_nxt.buf_todo = 1'b0;
      st_nxt.buf_held = 1'b1;
    end
    if (i_free_gnt) st_nxt.buf_held = 1'b0;
    if (i_snp_gnt) begin
      st_nxt.snp_todo = 1'b0;
      st_nxt.snp_wait = 1'b1;
    end
    if (i_wr_gnt) begin
      st_nxt.wr_todo      = 1'b0;
      st_nxt.wr_sent_wait = 1'b1;
      st_nxt.wr_comp_wait = 1'b1;
    end
    if (i_err_gnt) begin
      if (st_r.snp_err_todo) st_nxt.snp_err_todo = 1'b0;
      else st_nxt.err_todo = 1'b0;
    end

    if (i_snp_done_valid) begin
      st_nxt.snp_wait     = 1'b0;
      st_nxt.wr_todo      = st_r.buf_held && i_snp_done.got_data && i_snp_done.pass_dirty;
      st_nxt.snp_err_todo = i_snp_done.resp_err != ERR_OK;
    end
    if (i_sent_evt_valid && i_sent_evt.dest == SENT_TO_SN) st_nxt.wr_sent_wait = 1'b0;
    if (i_wr_evt_valid && i_wr_evt.kind == MEM_EVT_WR_COMP) begin
      st_nxt.wr_comp_wait = 1'b0;
      st_nxt.err_todo     = i_wr_evt.resp_err != ERR_OK;
    end

    if (i_release_gnt || i_remove) st_nxt = '0;

    // Only a U victim can return data, so only it takes a buffer first
    if (i_load) begin
      st_nxt          = '0;
      st_nxt.valid    = 1'b1;
      st_nxt.presence = i_victim.presence;
      st_nxt.snp_todo = i_victim.presence != '0;
      st_nxt.buf_todo = i_victim.uniq && i_victim.presence != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // Requests stand in for their grants, as in a tracker entry
  assign o_cg_en = i_load || i_remove || o_release_req || o_snp_req || o_buf_req || o_wr_req ||
                   o_free_req || o_err_req || i_snp_done_valid || i_sent_evt_valid ||
                   i_wr_evt_valid;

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
  else $error("victim context state changes with its clock enable low");
  a_load_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (!st_r.valid || i_remove));
  a_remove_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_remove |-> (st_r.valid && !i_active));
  a_no_double_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_gnt |-> !st_r.buf_held);
  a_snoop_done_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_done_valid |-> st_r.snp_wait);
  a_sent_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_sent_evt_valid |-> (i_sent_evt.dest == SENT_TO_SN && st_r.wr_sent_wait));
  a_write_comp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_evt_valid |-> st_r.wr_comp_wait);

  // Grants find the gate open and their own request set
  a_cg_gnt_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_release_gnt || i_snp_gnt || i_buf_gnt || i_free_gnt || i_wr_gnt || i_err_gnt ||
     i_snp_done_valid || i_sent_evt_valid || i_wr_evt_valid) |-> o_cg_en)
  else $error("victim context grant or event with its clock gate closed");
  a_release_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_gnt |-> o_release_req);
  a_snp_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snp_gnt |-> o_snp_req);
  a_buf_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_buf_gnt |-> o_buf_req);
  a_free_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_gnt |-> o_free_req);
  a_wr_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_gnt |-> o_wr_req);
  a_err_gnt_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_gnt |-> o_err_req);
`endif

endmodule
