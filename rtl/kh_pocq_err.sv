// =============================================================================
// kh_pocq_err.sv  Tracker error reports and stray CompAck counts
// =============================================================================

module kh_pocq_err
  import kh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cg_en,

    input logic [NUM_RN-1:0] i_comp_ack_stray,

    input  logic        [NUM_CTX-1:0] i_err_req,
    input  kh_err_evt_t [NUM_CTX-1:0] i_err_pay,
    output logic        [NUM_CTX-1:0] o_err_gnt,

    output logic        o_err_valid,
    output kh_err_evt_t o_err,
    output logic        o_busy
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
  // Error log
  // ---------------------------------------------------------------------------

  // Each port holds its stray CompAcks in a slot with a count, so none is
  // lost when several ports send one at once or a flow error is reported.
  // Ports are served in round robin and take turns with the flow errors. The
  // strays are registered first to keep the slots off the CompAck match path.
  logic        [  NUM_CTX-1:0] err_arb_gnt;
  logic        [    CTX_W-1:0] err_idx;
  logic                        err_any;
  logic                        stray_take;
  logic                        stray_turn_r;
  logic        [   NUM_RN-1:0] stray_in_r;
  logic        [   NUM_RN-1:0] stray_pend_r;
  logic        [ERR_CNT_W-1:0] stray_cnt_r   [NUM_RN];
  logic        [   NUM_RN-1:0] stray_gnt;
  logic        [   NUM_RN-1:0] stray_taken;
  /* verilator lint_off UNUSEDSIGNAL */  // the report is taken from the one-hot grant
  logic        [     RN_W-1:0] stray_gnt_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  kh_err_evt_t                 stray_evt;

  assign stray_take  = (stray_pend_r != '0) && (!err_any || stray_turn_r);
  assign stray_taken = stray_take ? stray_gnt : '0;

  kh_pocq_arb #(
      .N   (NUM_CTX),
      .HOLD(1'b1)
  ) u_err_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_err_req),
      .i_first  ('0),
      .i_ready  (!stray_take),
      .o_valid  (err_any),
      .o_gnt    (err_arb_gnt),
      .o_gnt_idx(err_idx),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_held   ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_err_gnt = stray_take ? '0 : err_arb_gnt;

  kh_rr_arb #(
      .N(NUM_RN)
  ) u_stray_arb (
      .i_clk    (gclk),
      .i_rst_n  (i_rst_n),
      .i_req    (stray_pend_r),
      .i_advance(stray_take),
      .o_gnt    (stray_gnt),
      .o_gnt_idx(stray_gnt_idx)
  );

  always_ff @(posedge gclk) begin
    if (!i_rst_n) begin
      stray_in_r   <= '0;
      stray_pend_r <= '0;
      stray_turn_r <= 1'b0;
      for (int p = 0; p < NUM_RN; p++) stray_cnt_r[p] <= '0;
    end else begin
      stray_in_r   <= i_comp_ack_stray;
      stray_pend_r <= (stray_pend_r & ~stray_taken) | stray_in_r;
      for (int p = 0; p < NUM_RN; p++) begin
        if (stray_taken[p]) stray_cnt_r[p] <= ERR_CNT_W'(stray_in_r[p]);
        else if (stray_in_r[p]) stray_cnt_r[p] <= stray_cnt_r[p] + 1'b1;
      end
      if ((stray_pend_r != '0) && err_any) stray_turn_r <= !stray_turn_r;
    end
  end

  always_comb begin
    stray_evt      = '0;
    stray_evt.kind = EVT_ERR_STRAY_RSP;
    for (int p = 0; p < NUM_RN; p++) begin
      if (stray_gnt[p]) begin
        stray_evt.count = stray_evt.count | stray_cnt_r[p];
        stray_evt.port  = stray_evt.port | (RN_W + 1)'(p);
      end
    end
  end

  always_comb begin
    o_err_valid = err_any || (stray_pend_r != '0);
    o_err       = i_err_pay[err_idx];
    if (stray_take) o_err = stray_evt;
  end

  assign o_busy = (stray_in_r != '0) || (stray_pend_r != '0);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A held port is served within 2 * NUM_RN cycles, one stray a cycle each
  for (genvar p = 0; p < NUM_RN; p++) begin : g_stray_check
    a_stray_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stray_pend_r[p] |-> (stray_cnt_r[p] <= ERR_CNT_W'(2 * NUM_RN + 1)));
  end

  a_flow_report_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (err_any && !stray_take) |-> (i_err_pay[err_idx].count != '0))
  else $error("tracker error report stands for no error");

  // Gated registers hold while the enable is low
  a_cg_hold_stray :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_comp_ack_stray != '0) || (stray_in_r != '0) || (stray_pend_r != '0) || (i_err_req != '0))
      |-> i_cg_en)
  else $error("tracker error arbiter changes with its clock enable low");
`endif

endmodule
