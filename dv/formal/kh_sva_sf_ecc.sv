// =============================================================================
// kh_sva_sf_ecc.sv  Snoop-filter SECDED properties for simulation
// =============================================================================

module kh_sva_sf_ecc
  import kh_pkg::*;
  import kh_sf_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic         [SF_MACROS-1:0] s2_mask_r,
    input logic         [SF_MACROS-1:0] from_bypass,
    input kh_sf_row_t                   ram_rdata  [SF_MACROS],
    input kh_sf_check_t                 check      [  SF_WAYS]
);

  localparam int WAYS_W = SF_WAYS_PER_MACRO;

  // Only the ways of a macro read in L2 are checked, because the others
  // hold no lookup's data
  for (genvar m = 0; m < SF_MACROS; m++) begin : g_macro
    for (genvar w = 0; w < WAYS_W; w++) begin : g_way
      kh_sf_check_t recheck;
      logic         seen;

      assign recheck = kh_sf_ecc_check(check[m*WAYS_W+w].fixed);
      assign seen    = s2_mask_r[m] && !from_bypass[m];

      a_clean :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (seen && !check[m*WAYS_W+w].sbe && !check[m*WAYS_W+w].dbe) |->
        (ram_rdata[m].way[w].ecc == kh_sf_ecc_encode(
          ram_rdata[m].way[w].entry
      )))
      else $error("word passed as clean is no codeword");

      a_single_corrected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (seen && check[m*WAYS_W+w].sbe) |->
        (!check[m*WAYS_W+w].dbe && !recheck.sbe && !recheck.dbe))
      else $error("corrected word is no codeword");

      a_double_flagged :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (seen && check[m*WAYS_W+w].dbe) |-> !check[m*WAYS_W+w].sbe)
      else $error("word flagged both corrected and uncorrectable");
    end
  end

endmodule

bind kh_sf_bank kh_sva_sf_ecc u_sva_sf_ecc (.*);
