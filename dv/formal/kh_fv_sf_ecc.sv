// =============================================================================
// kh_fv_sf_ecc.sv  Formal harness of the snoop-filter SECDED functions
// =============================================================================

module kh_fv_sf_ecc #(
    parameter string PROPERTY = "all"
) (
    input kh_pkg::kh_sf_entry_t       i_entry,
    input logic                 [7:0] i_first,
    input logic                 [7:0] i_second
);

  import kh_pkg::*;
  import kh_sf_pkg::*;

  localparam int WORD_W = $bits(kh_sf_entry_ecc_t);

  // ---------------------------------------------------------------------------
  // Codeword and its flipped copies
  // ---------------------------------------------------------------------------

  kh_sf_entry_ecc_t              clean;
  logic             [WORD_W-1:0] first_mask;
  logic             [WORD_W-1:0] second_mask;
  logic                          in_range;
  kh_sf_check_t                  none_res;
  kh_sf_check_t                  one_res;
  kh_sf_check_t                  two_res;

  assign clean.entry = i_entry;
  assign clean.ecc = kh_sf_ecc_encode(i_entry);

  assign in_range = (int'(i_first) < WORD_W) && (int'(i_second) < WORD_W) && (i_first != i_second);
  assign first_mask = WORD_W'(1) << i_first;
  assign second_mask = WORD_W'(1) << i_second;

  assign none_res = kh_sf_ecc_check(clean);
  assign one_res = kh_sf_ecc_check(kh_sf_entry_ecc_t'(clean ^ first_mask));
  assign two_res = kh_sf_ecc_check(kh_sf_entry_ecc_t'(clean ^ first_mask ^ second_mask));

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  if (PROPERTY == "all" || PROPERTY == "clean") begin : g_clean
    always_comb begin
      assert (!none_res.sbe && !none_res.dbe && (none_res.fixed == clean));
    end
  end

  // Every single flip, data or check bit, is corrected
  if (PROPERTY == "all" || PROPERTY == "single_corrected") begin : g_single
    always_comb begin
      if (in_range) assert (one_res.sbe && !one_res.dbe && (one_res.fixed == clean));
    end
  end

  // Every double flip is flagged and never taken for a single one
  if (PROPERTY == "all" || PROPERTY == "double_flagged") begin : g_double
    always_comb begin
      if (in_range) assert (two_res.dbe && !two_res.sbe);
    end
  end

endmodule
