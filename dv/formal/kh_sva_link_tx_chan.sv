// =============================================================================
// kh_sva_link_tx_chan.sv  Transmit channel credit properties for simulation
// =============================================================================

module kh_sva_link_tx_chan (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    input logic                                       i_cg_en,
    input kh_pkg::kh_link_state_e                     i_state,
    input logic                                       i_lcrdv,
    input logic                                       o_flitv,
    input logic                                       o_return,
    input logic                   [kh_pkg::CRD_W-1:0] crd_r,
    input logic                   [kh_pkg::CRD_W-1:0] crd_nxt,
    input kh_pkg::kh_link_state_e                     state_r
);

  import kh_pkg::*;

  // Credits granted by the partner and not yet used, counted from the link
  logic [CRD_W:0] granted_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) granted_r <= '0;
    else granted_r <= granted_r + (CRD_W + 1)'(i_lcrdv) - (CRD_W + 1)'(o_flitv);
  end

  a_credit_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((CRD_W + 1)'(crd_r) == granted_r) && (int'(crd_r) <= LINK_CREDITS_MAX) &&
    (!o_flitv || (crd_r != '0)) && (!o_flitv || o_return || (i_state == LINK_RUN)) &&
    (!o_return || (i_state != LINK_RUN)))
  else $error("transmit credit count wrong or flit sent without a credit");

  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_state == LINK_DEACTIVATE) && (state_r == LINK_DEACTIVATE) && (crd_r != '0)) |->
    (o_return && o_flitv))
  else $error("transmit credit kept in DEACTIVATE");

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((crd_nxt != crd_r) || (i_state != state_r)) |-> i_cg_en)
  else $error("transmit channel changes with the clock enable low");

endmodule

bind kh_link_tx_chan kh_sva_link_tx_chan u_sva_link_tx_chan (.*);
