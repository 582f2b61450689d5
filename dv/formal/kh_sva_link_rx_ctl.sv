// =============================================================================
// kh_sva_link_rx_ctl.sv  Receive link handshake properties for simulation
// =============================================================================

module kh_sva_link_rx_ctl #(
    parameter int CHANNELS = 1
) (
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_req,
    input logic                i_hold,
    input logic [CHANNELS-1:0] i_crd_clear,
    input logic                o_ack,
    input logic                o_run
);

  logic all_clear;

  assign all_clear = &i_crd_clear;

  a_ack_rises_on_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ack ##1 o_ack |-> $past(i_req))
  else $error("receive acknowledge rose without a request");

  a_ack_falls_on_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack ##1 !o_ack |-> !$past(i_req))
  else $error("receive acknowledge fell with the request high");

  a_ack_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((i_req && !o_ack && !i_hold) |=> o_ack) and ((!i_req && o_ack && all_clear && !o_run) |=> !o_ack))
  else $error("receive acknowledge did not follow the request");

  a_run_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 (o_run == $past(i_req && o_ack)))
  else $error("receive RUN does not follow the handshake");

  a_stop_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!o_ack && !i_req) |-> all_clear)
  else $error("receive link in STOP with credits out");

endmodule

bind kh_link_rx_ctl kh_sva_link_rx_ctl #(.CHANNELS(CHANNELS)) u_sva_link_rx_ctl (.*);
