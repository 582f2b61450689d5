// =============================================================================
// kh_sf_set_state.sv  Bank flop tree and damaged-set table
// =============================================================================

module kh_sf_set_state
  import kh_pkg::*;
  import kh_sf_pkg::*;
#(
    localparam int USED_W = $clog2(kh_pkg::SF_DAMAGED_SETS + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_gclk,
    input  logic                  i_cg_en,
    input  logic                  i_rst_n,
    input  logic                  i_valid,
    input  logic [  SF_ROW_W-1:0] i_row,
    input  logic                  i_touch,
    input  logic [SF_MACRO_W-1:0] i_touch_macro,
    input  logic                  i_dbe,
    output logic [ SF_PLRU_W-1:0] o_top_plru,
    output logic                  o_damaged,
    output logic [    USED_W-1:0] o_damaged_used,
    output logic                  o_damaged_bank
);

  localparam int DMG_W = $clog2(SF_DAMAGED_SETS);

  typedef logic [SF_ROW_W-1:0] row_t;

  // ---------------------------------------------------------------------------
  // Flop tree
  // ---------------------------------------------------------------------------

  logic [SF_PLRU_W-1:0] top_plru_r      [SF_ROWS];
  logic                 plru_wr_r;
  row_t                 plru_wr_row_r;
  logic [SF_PLRU_W-1:0] plru_wr_value_r;

  assign o_top_plru = (plru_wr_r && (plru_wr_row_r == i_row)) ? plru_wr_value_r : top_plru_r[i_row];

  // Flop tree of every set. The update is written a cycle late to keep the
  // row decode off the L2 path, and the next lookup reads it from the
  // pending copy.
  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      plru_wr_r <= 1'b0;
    end else begin
      plru_wr_r <= i_touch;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (i_valid) begin
      plru_wr_row_r   <= i_row;
      plru_wr_value_r <= kh_sf_plru_touch(o_top_plru, i_touch_macro);
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < SF_ROWS; r++) top_plru_r[r] <= '0;
    end else if (plru_wr_r) begin
      top_plru_r[plru_wr_row_r] <= plru_wr_value_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Damaged sets
  // ---------------------------------------------------------------------------

  logic [SF_DAMAGED_SETS-1:0] dmg_valid_r;
  row_t                       dmg_row_r    [SF_DAMAGED_SETS];
  logic                       dmg_all_r;
  logic [SF_DAMAGED_SETS-1:0] dmg_match;
  logic                       dmg_free_any;
  logic [          DMG_W-1:0] dmg_free_idx;

  always_comb begin
    for (int k = 0; k < SF_DAMAGED_SETS; k++) begin
      dmg_match[k] = dmg_valid_r[k] && (dmg_row_r[k] == i_row);
    end
  end

  assign o_damaged = dmg_all_r || (dmg_match != '0);

  always_comb begin
    dmg_free_any = 1'b0;
    dmg_free_idx = '0;
    for (int k = SF_DAMAGED_SETS - 1; k >= 0; k--) begin
      if (!dmg_valid_r[k]) begin
        dmg_free_any = 1'b1;
        dmg_free_idx = DMG_W'(k);
      end
    end
  end

  always_ff @(posedge i_gclk) begin
    if (!i_rst_n) begin
      dmg_valid_r <= '0;
      dmg_all_r   <= 1'b0;
    end else if (i_dbe && !o_damaged) begin
      if (dmg_free_any) dmg_valid_r[dmg_free_idx] <= 1'b1;
      else dmg_all_r <= 1'b1;
    end
  end

  always_ff @(posedge i_gclk) begin
    if (i_dbe && !o_damaged && dmg_free_any) dmg_row_r[dmg_free_idx] <= i_row;
  end

  assign o_damaged_used = USED_W'($countones(dmg_valid_r));
  assign o_damaged_bank = dmg_all_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_cg_hold_plru :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid || i_touch || plru_wr_r) |-> i_cg_en)
  else $error("SF bank flop tree changes with its clock enable low");
  a_cg_hold_damage :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_dbe && !o_damaged) |-> i_cg_en)
  else $error("SF bank damaged-set list changes with its clock enable low");
`endif

endmodule
