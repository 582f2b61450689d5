// =============================================================================
// kh_sva_link_tx_ctl.sv  Transmit link handshake properties for simulation
// =============================================================================

module kh_sva_link_tx_ctl (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_cg_en,
    input logic                   i_stop,
    input logic                   i_ack,
    input logic                   o_req,
    input kh_pkg::kh_link_state_e o_state,
    input logic                   req_r,
    input logic                   req_nxt
);

  import kh_pkg::*;

  a_req_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 (o_req != $past(
      o_req
  )) |-> ($past(
      o_req
  ) == $past(
      i_ack
  )))
  else $error("transmit request changed during a handshake");

  a_req_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((!o_req && !i_ack && !i_stop) |=> o_req) and ((o_req && i_ack && i_stop) |=> !o_req))
  else $error("transmit request did not follow the stop input");

  a_state_names_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_state == (!o_req ? (i_ack ? LINK_DEACTIVATE : LINK_STOP) :
                         (i_ack ? LINK_RUN : LINK_ACTIVATE)))
  else $error("transmit link state does not match the handshake");

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_nxt != req_r) |-> i_cg_en)
  else $error("transmit request changes with the clock enable low");

endmodule

bind kh_link_tx_ctl kh_sva_link_tx_ctl u_sva_link_tx_ctl (.*);
