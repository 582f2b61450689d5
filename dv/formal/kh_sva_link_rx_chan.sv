// =============================================================================
// kh_sva_link_rx_chan.sv  Receive channel credit properties for simulation
// =============================================================================

module kh_sva_link_rx_chan #(
    parameter  int DEPTH = 4,
    localparam int CNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_cg_en,
    input logic             i_run,
    input logic             i_flitv,
    input logic             i_lcrd_return,
    input logic             i_drop,
    input logic             i_ready,
    input logic             o_lcrdv,
    input logic             o_valid,
    input logic             o_push,
    input logic             take,
    input logic [CNT_W-1:0] crd_out_r,
    input logic [CNT_W-1:0] crd_out_nxt,
    input logic [CNT_W-1:0] occupancy,
    input logic             offer_r,
    input logic             offer_nxt
);

  // Credits held by the partner, counted from the link
  logic [CNT_W:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_r <= '0;
    else held_r <= held_r + (CNT_W + 1)'(o_lcrdv) - (CNT_W + 1)'(take);
  end

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((int'(crd_out_r) + int'(occupancy)) <= DEPTH) && (!o_lcrdv || i_run))
  else $error("receive credits out exceed the free buffer space");

  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((CNT_W + 1)'(crd_out_r) == held_r) &&
    (!(i_flitv && take && !i_lcrd_return && !i_drop) || o_push))
  else $error("receive credit lost or flit on a credit dropped");

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((crd_out_nxt != crd_out_r) || (offer_nxt != offer_r) || o_push || (o_valid && i_ready))
    |-> i_cg_en)
  else $error("receive channel changes with the clock enable low");

endmodule

bind kh_link_rx_chan kh_sva_link_rx_chan #(.DEPTH(DEPTH)) u_sva_link_rx_chan (.*);
