// =============================================================================
// kh_sva_dbuf.sv  Line buffer allocation properties for simulation
// =============================================================================

module kh_sva_dbuf
  import kh_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input kh_buf_alloc_t                i_alloc,
    input logic                         o_alloc_gnt,
    input logic                         i_free_valid,
    input kh_ctx_t                      i_free_ctx,
    input logic          [NUM_DBUF-1:0] alloc_mask,
    input logic          [NUM_DBUF-1:0] free_mask,
    input logic          [NUM_DBUF-1:0] used_r
);

  // Buffers each context holds, counted from the grants and releases
  logic [ NUM_CTX-1:0][NUM_DBUF-1:0] held_r;
  logic [NUM_DBUF-1:0]               held_any;
  logic                              shared;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CTX; c++) begin
      if (!i_rst_n) held_r[c] <= '0;
      else if (o_alloc_gnt && (int'(i_alloc.ctx) == c)) held_r[c] <= alloc_mask;
      else if (i_free_valid && (int'(i_free_ctx) == c)) held_r[c] <= '0;
    end
  end

  always_comb begin
    held_any = '0;
    shared   = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if ((held_any & held_r[c]) != '0) shared = 1'b1;
      held_any = held_any | held_r[c];
    end
  end

  a_alloc_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_alloc_gnt |-> (((alloc_mask & used_r) == '0) && ($countones(
      alloc_mask
  ) == int'(i_alloc.count))))
  else $error("line buffer granted twice or in the wrong number");

  a_none_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (used_r == held_any) && !shared && (!i_free_valid || (free_mask == held_r[i_free_ctx])))
  else $error("line buffer lost, shared or freed for the wrong context");

endmodule

bind kh_dbuf kh_sva_dbuf u_sva_dbuf (.*);
