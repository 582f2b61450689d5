// =============================================================================
// kh_sva_excl.sv  Exclusive monitor clock-gate property for simulation
// =============================================================================

module kh_sva_excl
  import kh_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          o_cg_en,
    input kh_excl_req_t  i_req,
    input logic          req_valid_r,
    input kh_excl_req_t  req_r,
    input kh_rnf_vec_t   connected_r,
    input logic          done_valid_r,
    input kh_excl_done_t done_r,
    input logic [NUM_EXCL_MON-1:0] mon_valid_r
);

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_cg_en |=> ({req_valid_r, connected_r, done_valid_r, done_r, mon_valid_r} ==
                  $past(
      {req_valid_r, connected_r, done_valid_r, done_r, mon_valid_r}
  )))
  else $error("exclusive monitor register moved across an edge with its clock enable low");

  // The request register has no reset or load condition and is read only
  // under its valid bit, so it is checked there
  a_cg_hold_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_valid_r |-> $past(o_cg_en) && (req_r == $past(i_req)))
  else $error("exclusive monitor request register does not hold the request it was given");

endmodule

bind kh_excl kh_sva_excl u_sva_excl (.*);
