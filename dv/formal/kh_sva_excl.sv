// =============================================================================
// kh_sva_excl.sv  Exclusive monitor clock-gate property for simulation
// =============================================================================

module kh_sva_excl
  import kh_pkg::*;
(
    input logic          i_clk,
    input logic          i_rst_n,
    input logic          o_cg_en,
    input logic          req_valid_r,
    input kh_excl_req_t  req_r,
    input kh_rnf_vec_t   connected_r,
    input logic          done_valid_r,
    input kh_excl_done_t done_r
);

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_cg_en |=> ({req_valid_r, req_r, connected_r, done_valid_r, done_r} ==
                  $past(
      {req_valid_r, req_r, connected_r, done_valid_r, done_r}
  )))
  else $error("exclusive monitor register moved across an edge with its clock enable low");

endmodule

bind kh_excl kh_sva_excl u_sva_excl (.*);
