// =============================================================================
// kh_sva_pocq_victim.sv  Victim context clock-gate property for simulation
// =============================================================================

module kh_sva_pocq_victim
  import kh_pocq_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            o_cg_en,
    input kh_pocq_victim_t st_r
);

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cg_en |=> (st_r == $past(st_r)))
  else $error("victim context state moved across an edge with its clock enable low");

endmodule

bind kh_pocq_victim kh_sva_pocq_victim u_sva_pocq_victim (.*);
