// =============================================================================
// kh_sva_pocq_entry.sv  Tracker entry clock-gate property for simulation
// =============================================================================

module kh_sva_pocq_entry
  import kh_pocq_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           o_cg_en,
    input kh_pocq_entry_t st_r
);

  a_cg_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_cg_en |=> (st_r == $past(st_r)))
  else $error("tracker entry state moved across an edge with its clock enable low");

endmodule

bind kh_pocq_entry kh_sva_pocq_entry u_sva_pocq_entry (.*);
