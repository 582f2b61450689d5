// =============================================================================
// kh_amo.sv  Atomic unit: buffer reads, ALU and NewData writes
// =============================================================================

module kh_amo
  import kh_pkg::*;
#(
    parameter int WR_DEPTH  = 4,
    parameter int REQ_DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_req_valid,
    input  kh_amo_req_t i_req,
    output logic        o_req_ready,

    output logic        o_rd_valid,
    output kh_buf_ref_t o_rd,
    input  logic        i_rd_ready,

    input logic         i_rd_data_valid,
    input kh_buf_beat_t i_rd_data,

    output logic         o_wr_valid,
    output kh_buf_ref_t  o_wr,
    output kh_buf_beat_t o_wr_data,
    input  logic         i_wr_ready,

    output logic    o_done_valid,
    output kh_ctx_t o_done_ctx,

    output logic o_busy,
    output logic o_cg_en
);

  localparam int REQ_W = $bits(kh_amo_req_t);
  localparam int WR_W = 1 + $bits(kh_buf_ref_t) + $bits(kh_buf_beat_t);
  localparam int CREDIT_W = $clog2(WR_DEPTH + 1);
  localparam int REQ_CNT_W = $clog2(REQ_DEPTH + 1);

  // Each request reads three beats in this order. The operand beat of TxnData
  // comes first so that it is held when the InitialData beat arrives.
  typedef enum logic [1:0] {
    PHASE_TXN  = 2'd0,
    PHASE_INIT = 2'd1,
    PHASE_COPY = 2'd2
  } phase_e;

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
  // Request intake
  // ---------------------------------------------------------------------------

  logic                        accept_valid_r;
  kh_amo_req_t                 accept_req_r;
  logic                        wait_valid_r;
  kh_amo_req_t                 wait_req_r;
  logic                        issue_valid_r;
  kh_amo_req_t                 issue_req_r;
  phase_e                      issue_phase_r;
  kh_amo_req_t                 next_req;
  logic                        issue_start;
  logic                        request_busy;
  logic                        req_fire;
  logic                        rd_fire;
  logic                        issue_last;
  logic                        pend_full;
  logic                        pend_empty;
  kh_amo_req_t                 pend_req;
  logic                        pend_pop;

  logic        [REQ_CNT_W-1:0] pend_count;

  assign o_req_ready = !accept_valid_r && !wait_valid_r;
  assign req_fire    = i_req_valid && o_req_ready;

  // The intake register has a gate of its own, opened by an accepted
  // request, whose valid leaves the tracker early. The request itself arrives
  // late from the atomic arbiter's select, so it meets no load mux here. A
  // request that cannot start its reads at once moves to the wait register.
  logic accept_gclk;

  kh_clkgate u_accept_cg (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_en     (req_fire),
      .i_test_en(1'b0),
      .o_gclk   (accept_gclk)
  );

  always_ff @(posedge accept_gclk) begin
    accept_req_r <= i_req;
  end

  always_ff @(posedge gclk) begin
    if (accept_valid_r) begin
      wait_req_r <= accept_req_r;
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      accept_valid_r <= 1'b0;
      wait_valid_r   <= 1'b0;
    end else begin
      accept_valid_r <= req_fire;
      if (issue_start) begin
        wait_valid_r <= 1'b0;
      end else if (accept_valid_r) begin
        wait_valid_r <= 1'b1;
      end
    end
  end

  // Reads start once the previous request's reads are done and the queue has room
  assign next_req    = wait_valid_r ? wait_req_r : accept_req_r;
  assign issue_start = (accept_valid_r || wait_valid_r) && !issue_valid_r && !pend_full;

  always_ff @(posedge gclk) begin
    if (issue_start) begin
      issue_req_r <= next_req;
    end
  end

  assign request_busy = accept_valid_r || wait_valid_r || issue_valid_r;

  // Requests whose beats are still to return, oldest first
  kh_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(REQ_DEPTH)
  ) u_pend (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_push (issue_start),
      .i_data (next_req),
      .i_pop  (pend_pop),
      .o_data (pend_req),
      .o_empty(pend_empty),
      .o_full (pend_full),
      .o_count(pend_count)
  );

  // ---------------------------------------------------------------------------
  // Buffer reads
  // ---------------------------------------------------------------------------

  // Every InitialData read becomes one NewData beat, so it needs a write slot
  logic [CREDIT_W-1:0] credit_r;
  logic                credit_take;
  logic                credit_give;

  assign o_rd_valid  = issue_valid_r && ((issue_phase_r == PHASE_TXN) || (credit_r != '0));
  assign rd_fire     = o_rd_valid && i_rd_ready;
  assign issue_last  = rd_fire && (issue_phase_r == PHASE_COPY);
  assign credit_take = rd_fire && (issue_phase_r != PHASE_TXN);

  always_comb begin
    o_rd.ctx  = issue_req_r.ctx;
    o_rd.sel  = BUF_SEL_INITIAL;
    o_rd.beat = issue_req_r.offset[LINE_OFS_W-1];
    unique case (issue_phase_r)
      PHASE_TXN: o_rd.sel = BUF_SEL_TXN;
      PHASE_COPY: o_rd.beat = ~issue_req_r.offset[LINE_OFS_W-1];
      default: ;
    endcase
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      issue_phase_r <= PHASE_TXN;
    end else begin
      if (issue_start) begin
        issue_valid_r <= 1'b1;
        issue_phase_r <= PHASE_TXN;
      end else if (issue_last) begin
        issue_valid_r <= 1'b0;
      end else if (rd_fire) begin
        issue_phase_r <= phase_e'(issue_phase_r + 2'd1);
      end
    end
  end

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(WR_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(credit_take) + CREDIT_W'(credit_give);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  phase_e                ret_phase_r;
  logic   [  DATA_W-1:0] txn_data_r;
  logic   [POISON_W-1:0] txn_poison_r;
  logic                  alu_load;
  logic                  alu_valid;

  assign alu_load  = i_rd_data_valid && (ret_phase_r == PHASE_TXN);
  assign alu_valid = i_rd_data_valid && (ret_phase_r != PHASE_TXN);
  assign pend_pop  = i_rd_data_valid && (ret_phase_r == PHASE_COPY);

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      ret_phase_r <= PHASE_TXN;
    end else if (i_rd_data_valid) begin
      ret_phase_r <= (ret_phase_r == PHASE_COPY) ? PHASE_TXN : phase_e'(ret_phase_r + 2'd1);
    end
  end

  always_ff @(posedge gclk) begin
    if (i_rd_data_valid && (ret_phase_r == PHASE_TXN)) begin
      txn_data_r   <= i_rd_data.data;
      txn_poison_r <= i_rd_data.poison;
    end
  end

  logic                       alu_out_valid;
  logic                       alu_out_last;
  kh_buf_ref_t                alu_out_ref;
  logic        [  DATA_W-1:0] alu_out_data;
  logic        [POISON_W-1:0] alu_out_poison;
  logic                       alu_busy;

  kh_amo_alu u_alu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cg_en      (o_cg_en),
      .i_load       (alu_load),
      .i_req        (pend_req),
      .i_valid      (alu_valid),
      .i_copy       (ret_phase_r == PHASE_COPY),
      .i_init_data  (i_rd_data.data),
      .i_init_poison(i_rd_data.poison),
      .i_txn_data   (txn_data_r),
      .i_txn_poison (txn_poison_r),
      .o_valid      (alu_out_valid),
      .o_last       (alu_out_last),
      .o_ref        (alu_out_ref),
      .o_data       (alu_out_data),
      .o_poison     (alu_out_poison),
      .o_busy       (alu_busy)
  );

  // ---------------------------------------------------------------------------
  // NewData writes
  // ---------------------------------------------------------------------------

  logic                        wr_empty;
  logic                        wr_full;
  logic                        wr_pop;
  logic                        wr_last;
  logic         [    WR_W-1:0] wr_head;
  kh_buf_beat_t                alu_out_beat;

  logic         [CREDIT_W-1:0] wr_count;

  assign alu_out_beat = '{data: alu_out_data, poison: alu_out_poison};

  kh_fifo #(
      .WIDTH(WR_W),
      .DEPTH(WR_DEPTH)
  ) u_wr (
      .i_clk  (gclk),
      .i_rst_n(i_rst_n),
      .i_push (alu_out_valid),
      .i_data ({alu_out_last, alu_out_ref, alu_out_beat}),
      .i_pop  (wr_pop),
      .o_data (wr_head),
      .o_empty(wr_empty),
      .o_full (wr_full),
      .o_count(wr_count)
  );

  assign {wr_last, o_wr, o_wr_data} = wr_head;
  assign o_wr_valid                 = !wr_empty;
  assign wr_pop                     = o_wr_valid && i_wr_ready;
  assign credit_give                = wr_pop;

  assign o_done_valid               = wr_pop && wr_last;
  assign o_done_ctx                 = o_wr.ctx;

  // ---------------------------------------------------------------------------
  // Activity
  // ---------------------------------------------------------------------------

  assign o_busy                     = request_busy || !pend_empty || alu_busy || !wr_empty;
  assign o_cg_en                    = o_busy || i_req_valid;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking

  a_req_hold :
  assert property (disable iff (!i_rst_n) i_req_valid && !o_req_ready |=> i_req_valid && $stable(
      i_req
  ));

  a_rd_hold :
  assert property (disable iff (!i_rst_n) o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
      o_rd
  ));

  a_wr_hold :
  assert property (disable iff (!i_rst_n) o_wr_valid && !i_wr_ready |=> o_wr_valid && $stable(
      o_wr
  ) && $stable(
      o_wr_data
  ));

  // Only one of the two registers holds a request
  a_intake_one :
  assert property (disable iff (!i_rst_n) !(accept_valid_r && wait_valid_r));

  // The issued request holds until its last read
  a_issue_req_hold :
  assert property (disable iff (!i_rst_n) issue_valid_r |=> $stable(issue_req_r));

  a_data_expected :
  assert property (disable iff (!i_rst_n) i_rd_data_valid |-> !pend_empty);

  a_wr_room :
  assert property (disable iff (!i_rst_n) alu_out_valid |-> !wr_full);

  // Write slots are either free, promised to a read in flight or occupied
  a_credit_bound :
  assert property (disable iff (!i_rst_n) (int'(credit_r) + int'(wr_count)) <= WR_DEPTH);

  a_pend_count :
  assert property (disable iff (!i_rst_n) pend_count <= REQ_CNT_W'(REQ_DEPTH));

  // Gated registers hold while the enable is low
  a_cg_hold_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue_start || pend_pop) |-> o_cg_en)
  else $error("atomic unit request queue moves with its clock enable low");

  // Loads exactly with an accepted request. Case equality, because the
  // register is unknown until the first request.
  a_cg_hold_accept_reg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> accept_req_r === $past(
      req_fire ? i_req : accept_req_r
  ))
  else $error("atomic unit intake register does not follow an accepted request");

  a_cg_hold_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (req_fire || accept_valid_r || issue_start) |-> o_cg_en)
  else $error("atomic unit request registers change with their clock enable low");

  // A start or a read always moves the valid flag or the phase
  a_cg_hold_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue_start || rd_fire) |-> o_cg_en)
  else $error("atomic unit read issue changes with its clock enable low");

  a_cg_hold_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (credit_take != credit_give) |-> o_cg_en)
  else $error("atomic unit write credits change with their clock enable low");

  a_cg_hold_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_data_valid |-> o_cg_en)
  else $error("atomic unit read data taken with its clock enable low");

  a_cg_hold_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (alu_out_valid || wr_pop) |-> o_cg_en)
  else $error("atomic unit NewData queue moves with its clock enable low");
`endif

endmodule
