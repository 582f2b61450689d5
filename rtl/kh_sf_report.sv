// =============================================================================
// kh_sf_report.sv  Bank error report and occupancy count
// =============================================================================

module kh_sf_report
  import kh_pkg::*;
  import kh_sf_pkg::*;
#(
    localparam int WAYS_W = kh_pkg::SF_WAYS_PER_MACRO,
    localparam int KINDS  = 2
) (
    input  logic                       i_clk,
    input  logic                       i_gclk,
    input  logic                       i_cg_en,
    input  logic                       i_rst_n,
    input  kh_line_t                   i_line,
    input  logic                       i_err,
    input  logic                       i_dbe,
    output logic        [   KINDS-1:0] o_err_pend,
    output logic                       o_err_valid,
    output kh_err_evt_t                o_err,
    input  logic                       i_err_ack,
    input  logic                       i_occ_inc,
    input  logic                       i_occ_drop,
    input  logic        [ SF_WAYS-1:0] i_occ_dbe,
    input  logic        [  WAYS_W-1:0] i_occ_gone,
    input  logic                       i_rc_start,
    input  logic                       i_rc_end,
    input  logic        [  WAYS_W-1:0] i_rc_live,
    input  logic                       i_rc_inc,
    input  logic                       i_rc_drop,
    input  logic        [ SF_WAYS-1:0] i_rc_dbe,
    output logic        [SF_OCC_W-1:0] o_occupancy,
    output logic                       o_occ_change
);

  // ---------------------------------------------------------------------------
  // Error report
  // ---------------------------------------------------------------------------

  // Corrected and uncorrectable errors are held apart, each with a count that
  // later errors of its kind add to. When both wait they are offered in turn.
  localparam int KIND_CORR = 0;
  localparam int KIND_UNCORR = 1;

  logic        [KINDS-1:0] err_pend_r;
  logic        [KINDS-1:0] err_pend_nxt;
  kh_err_evt_t [KINDS-1:0] err_r;
  logic        [KINDS-1:0] err_new;
  logic        [KINDS-1:0] err_taken;
  logic                    err_offer_r;
  logic                    err_offer;
  kh_addr_t                err_addr;

  assign err_new[KIND_CORR]   = i_err && !i_dbe;
  assign err_new[KIND_UNCORR] = i_dbe;
  assign err_addr             = {i_line, LINE_OFS_W'(0)};

  // Offer the slot not offered last, when both wait
  assign err_offer            = (err_pend_r == 2'b11) ? !err_offer_r : err_pend_r[KIND_UNCORR];
  assign err_taken            = i_err_ack ? (err_offer ? 2'b10 : 2'b01) : 2'b00;
  assign err_pend_nxt         = (err_pend_r & ~err_taken) | err_new;

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      err_pend_r  <= '0;
      err_offer_r <= 1'b0;
    end else begin
      err_pend_r <= err_pend_nxt;
      if (i_err_ack) err_offer_r <= err_offer;
    end
  end

  always_ff @(posedge i_gclk) begin
    for (int k = 0; k < KINDS; k++) begin
      if (err_new[k] && (!err_pend_r[k] || err_taken[k])) begin
        err_r[k].count <= ERR_CNT_W'(1);
        err_r[k].kind  <= (k == KIND_UNCORR) ? EVT_ERR_SF_UNCORRECTED : EVT_ERR_SF_CORRECTED;
        err_r[k].port  <= (RN_W + 1)'(NODE_HN);
        err_r[k].addr  <= err_addr;
      end else if (err_new[k]) begin
        err_r[k].count <= err_r[k].count + 1'b1;
      end
    end
  end

  assign o_err_pend = err_pend_r;
  assign o_err_valid = (err_pend_r != '0);
  assign o_err = err_r[err_offer];

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  // The events are registered and counted a cycle late, to keep the count's
  // adders off the L2 path.
  //
  // The running count follows the raw presence bits that the bank writes, so
  // it drifts when an uncorrectable entry's raw bits were wrong. A node sweep
  // recounts: each step adds its row's entries, and events in rows the sweep
  // has passed are applied to the recount too. When the sweep ends the
  // recount replaces the running count.
  localparam int DROP_W = $clog2(SF_WAYS + 1);
  localparam int LIVE_W = $clog2(WAYS_W + 1);

  logic                occ_inc_r;
  logic                occ_drop_r;
  logic [ SF_WAYS-1:0] occ_dbe_r;
  logic [  WAYS_W-1:0] occ_gone_r;
  logic [  DROP_W-1:0] occ_dec;
  logic [SF_OCC_W-1:0] occ_r;
  logic [SF_OCC_W-1:0] occ_nxt;

  logic                rc_start_r;
  logic                rc_end_r;
  logic [  WAYS_W-1:0] rc_live_r;
  logic                rc_inc_r;
  logic                rc_drop_r;
  logic [ SF_WAYS-1:0] rc_dbe_r;
  logic [  DROP_W-1:0] rc_dec;
  logic [  LIVE_W-1:0] rc_add;
  logic [SF_OCC_W-1:0] rc_r;
  logic [SF_OCC_W-1:0] rc_nxt;

  always_comb begin
    occ_dec = DROP_W'(occ_drop_r);
    for (int i = 0; i < SF_WAYS; i++) occ_dec = occ_dec + DROP_W'(occ_dbe_r[i]);
    for (int w = 0; w < WAYS_W; w++) occ_dec = occ_dec + DROP_W'(occ_gone_r[w]);

    rc_dec = DROP_W'(rc_drop_r);
    for (int i = 0; i < SF_WAYS; i++) rc_dec = rc_dec + DROP_W'(rc_dbe_r[i]);
    rc_add = LIVE_W'(rc_inc_r);
    for (int w = 0; w < WAYS_W; w++) rc_add = rc_add + LIVE_W'(rc_live_r[w]);
  end

  // A count never goes below zero, so a drift down stops there
  always_comb begin
    if (SF_OCC_W'(occ_dec) > occ_r + SF_OCC_W'(occ_inc_r)) occ_nxt = '0;
    else occ_nxt = occ_r + SF_OCC_W'(occ_inc_r) - SF_OCC_W'(occ_dec);

    if (SF_OCC_W'(rc_dec) > rc_r + SF_OCC_W'(rc_add)) rc_nxt = '0;
    else rc_nxt = rc_r + SF_OCC_W'(rc_add) - SF_OCC_W'(rc_dec);
    if (rc_start_r) rc_nxt = '0;
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      occ_inc_r  <= 1'b0;
      occ_drop_r <= 1'b0;
      occ_dbe_r  <= '0;
      occ_gone_r <= '0;
      rc_start_r <= 1'b0;
      rc_end_r   <= 1'b0;
      rc_live_r  <= '0;
      rc_inc_r   <= 1'b0;
      rc_drop_r  <= 1'b0;
      rc_dbe_r   <= '0;
      occ_r      <= '0;
      rc_r       <= '0;
    end else begin
      occ_inc_r  <= i_occ_inc;
      occ_drop_r <= i_occ_drop;
      occ_dbe_r  <= i_occ_dbe;
      occ_gone_r <= i_occ_gone;
      rc_start_r <= i_rc_start;
      rc_end_r   <= i_rc_end;
      rc_live_r  <= i_rc_live;
      rc_inc_r   <= i_rc_inc;
      rc_drop_r  <= i_rc_drop;
      rc_dbe_r   <= i_rc_dbe;
      occ_r      <= rc_end_r ? rc_nxt : occ_nxt;
      rc_r       <= rc_nxt;
    end
  end

  assign o_occupancy = occ_r;

  // The count may change in this cycle, taken from the event flops alone
  assign o_occ_change = occ_inc_r || occ_drop_r || (occ_dbe_r != '0) || (occ_gone_r != '0) ||
                        rc_end_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar k = 0; k < KINDS; k++) begin : g_err_check
    a_err_count_no_wrap :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      err_pend_r[k] |-> (err_r[k].count < ERR_CNT_W'(4 * SF_BANKS)));
  end
  a_cg_hold_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((err_pend_nxt != err_pend_r) || i_err_ack || (err_new != '0)) |-> i_cg_en)
  else $error("SF bank error report changes with its clock enable low");
  a_cg_hold_occupancy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (({i_occ_inc, i_occ_drop, i_occ_dbe, i_occ_gone, i_rc_start, i_rc_end, i_rc_live, i_rc_inc,
       i_rc_drop, i_rc_dbe}
      != {occ_inc_r, occ_drop_r, occ_dbe_r, occ_gone_r, rc_start_r, rc_end_r, rc_live_r, rc_inc_r,
          rc_drop_r, rc_dbe_r})
     || (occ_r != (rc_end_r ? rc_nxt : occ_nxt)) || (rc_r != rc_nxt)) |-> i_cg_en)
  else $error("SF bank occupancy count changes with its clock enable low");
`endif

endmodule
